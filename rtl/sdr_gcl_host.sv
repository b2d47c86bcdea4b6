// =============================================================================
// sdr_gcl_host.sv : register access and admin bank of one port
// =============================================================================

module sdr_gcl_host
  import sdr_pkg::*;
  import sdr_gcl_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                host_fence_i,
    // register access, one at a time, answered by host_done_o
    input  logic                                host_valid_i,
    input  logic                                host_write_i,
    input  logic          [               13:0] host_off_i,
    input  logic          [               31:0] host_wdata_i,
    input  logic          [               31:0] host_interval_i,
    output logic                                host_done_o,
    output sdr_ureg_rsp_t                       host_rsp_o,
    // list words through the list RAM port
    output logic                                ram_rd_req_o,
    output logic                                ram_wr_req_o,
    output logic          [     GCL_ADDR_W-1:0] ram_addr_o,
    output gcl_entry_t                          ram_entry_o,
    input  logic                                ram_gnt_i,
    input  gcl_entry_t                          ram_rdata_i,
    // commit latch, change state and status
    input  logic                                latch_i,
    input  logic                                pending_i,
    input  gcl_params_t                         oper_i,
    input  logic                                oper_bank_i,
    input  logic          [     SDR_TIME_W-1:0] change_time_i,
    input  logic          [      GCL_IDX_W-1:0] entry_i,
    input  logic          [SDR_NUM_CLASSES-1:0] open_i,
    input  logic                                hold_i,
    input  logic                                realign_i,
    output gcl_params_t                         admin_o,
    output logic                                written_o,
    output logic                                cancel_o,
    output logic                                bad_bank_o
);

  typedef enum logic [1:0] {
    HOST_IDLE,
    HOST_RAM,
    HOST_DATA
  } host_state_e;

  host_state_e host_q;
  logic host_word_q;
  logic host_done_q;
  sdr_ureg_rsp_t host_rsp_q;
  logic [GCL_ADDR_W-1:0] host_addr_q;
  gcl_entry_t host_entry_q;
  logic host_we_q;
  logic [31:0] change_latch_q;
  gcl_params_t admin_q;
  logic written_q;

  logic reg_space;
  logic admin_list;
  logic oper_list;
  logic [5:0] reg_index;
  logic [GCL_IDX_W-1:0] list_idx;
  logic [31:0] status_word;
  logic accept;

  assign accept = host_valid_i && (host_q == HOST_IDLE);
  assign reg_space = (host_off_i[13:8] == '0) && (host_off_i[1:0] == '0);
  assign admin_list = (host_off_i[13:11] == 3'b010);
  assign oper_list = (host_off_i[13:11] == 3'b100);
  assign reg_index = host_off_i[7:2];
  assign list_idx = host_off_i[10:3];

  assign status_word = {entry_i, 8'h00, open_i, 4'h0, hold_i, written_q, realign_i, pending_i};

  function automatic logic [31:0] params_word(input gcl_params_t p, input logic [3:0] index);
    unique case (index)
      4'd0: return {16'h0000, p.gates, 7'h00, p.enable};
      4'd1: return 32'(p.len);
      4'd2: return p.cycle;
      4'd3: return p.ext;
      4'd4: return 32'(p.base_ns);
      4'd5: return p.base_sec[31:0];
      4'd6: return 32'(p.base_sec[SDR_SEC_W-1:32]);
      4'd7: return p.hold_adv;
      4'd8: return p.release_adv;
      default: return '0;
    endcase
  endfunction

  // ===========================================================================
  // Field checks
  // ===========================================================================

  logic admin_reg;
  logic admin_bad;

  assign admin_reg = reg_space && (reg_index <= 6'd8);

  always_comb begin
    admin_bad = 1'b0;
    unique case (reg_index)
      6'd1: admin_bad = (host_wdata_i[GCL_LEN_W-1:0] > GCL_LEN_W'(2 ** GCL_IDX_W));
      6'd4: admin_bad = (host_wdata_i[SDR_NS_W-1:0] >= SDR_NS_W'(1_000_000_000));
      6'd7, 6'd8: admin_bad = (host_wdata_i > 32'(GCL_MAX_ADVANCE));
      default: admin_bad = 1'b0;
    endcase
  end

  // ===========================================================================
  // Access sequence
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_q <= HOST_IDLE;
      host_done_q <= 1'b0;
      host_rsp_q <= '0;
      host_we_q <= 1'b0;
      change_latch_q <= '0;
    end else begin
      host_done_q <= 1'b0;
      unique case (host_q)
        HOST_IDLE: begin
          if (host_valid_i) begin
            host_rsp_q <= '0;
            host_rsp_q.err <= SDR_UREG_OK;
            if (admin_list || oper_list) begin
              if (host_write_i && oper_list) begin
                host_rsp_q.bad_write <= 1'b1;
                host_done_q <= 1'b1;
              end else if (host_write_i && pending_i) begin
                host_rsp_q.err <= SDR_UREG_LATCHED;
                host_done_q <= 1'b1;
              end else if (host_write_i && host_off_i[2]) begin
                // word 1 goes to the holding register of sdr_gcl
                if (host_wdata_i < 32'(GCL_MIN_INTERVAL)) begin
                  host_rsp_q.err <= SDR_UREG_BAD_VALUE;
                end
                host_done_q <= 1'b1;
              end else if (host_write_i && ((host_wdata_i[9:8] == 2'd3) ||
                                            (host_interval_i < 32'(GCL_MIN_INTERVAL)))) begin
                host_rsp_q.err <= SDR_UREG_BAD_VALUE;
                host_done_q <= 1'b1;
              end else begin
                host_q <= HOST_RAM;
                host_we_q <= host_write_i;
              end
            end else if (admin_reg) begin
              if (!host_write_i) begin
                host_rsp_q.rdata <= params_word(admin_q, reg_index[3:0]);
              end else if (pending_i) begin
                host_rsp_q.err <= SDR_UREG_LATCHED;
              end else if (admin_bad) begin
                host_rsp_q.err <= SDR_UREG_BAD_VALUE;
              end
              host_done_q <= 1'b1;
            end else if (reg_space && reg_index >= 6'h10 && reg_index <= 6'h18) begin
              host_rsp_q.rdata <= params_word(oper_i, reg_index[3:0]);
              host_rsp_q.bad_write <= host_write_i;
              host_done_q <= 1'b1;
            end else if (reg_space && reg_index == 6'h20) begin
              host_rsp_q.rdata <= status_word;
              host_rsp_q.bad_write <= host_write_i;
              host_done_q <= 1'b1;
            end else if (reg_space && reg_index == 6'h21) begin
              host_rsp_q.bad_write <= host_write_i;
              if (!host_write_i) begin
                host_rsp_q.rdata <= change_time_i[31:0];
                host_rsp_q.latch <= 1'b1;
                host_rsp_q.rlatch <= change_time_i[63:32];
                change_latch_q <= change_time_i[63:32];
              end
              host_done_q <= 1'b1;
            end else if (reg_space && reg_index == 6'h22) begin
              host_rsp_q.rdata <= change_latch_q;
              host_rsp_q.bad_write <= host_write_i;
              host_done_q <= 1'b1;
            end else if (reg_space && reg_index == 6'h23) begin
              host_done_q <= 1'b1;
            end else begin
              host_rsp_q.err <= SDR_UREG_UNMAPPED;
              host_done_q <= 1'b1;
            end
          end
        end

        HOST_RAM: begin
          if (ram_gnt_i) begin
            if (host_we_q) begin
              host_q <= HOST_IDLE;
              host_done_q <= 1'b1;
            end else begin
              host_q <= HOST_DATA;
            end
          end
        end

        default: begin
          host_rsp_q.rdata <= host_word_q ? ram_rdata_i.interval :
              {22'h0, ram_rdata_i.op, ram_rdata_i.gates};
          host_q <= HOST_IDLE;
          host_done_q <= 1'b1;
        end
      endcase
    end
  end

  // List access operands, read only in HOST_RAM and HOST_DATA. They stay out
  // of the process with the asynchronous reset, where a flop without a reset
  // value holds through the reset and so takes the reset into its enable.
  always_ff @(posedge clk) begin
    if (accept) begin
      host_word_q <= host_off_i[2];
      host_addr_q <= {oper_list ? oper_bank_i : !oper_bank_i, list_idx};
      host_entry_q <= '{
          op: host_wdata_i[9:8],
          gates: host_wdata_i[7:0],
          interval: host_interval_i
      };
    end
  end

  assign ram_rd_req_o = (host_q == HOST_RAM) && !host_we_q;
  assign ram_wr_req_o = (host_q == HOST_RAM) && host_we_q;
  assign ram_addr_o = host_addr_q;
  assign ram_entry_o = host_entry_q;
  assign host_done_o = host_done_q;
  assign host_rsp_o = host_rsp_q;

  assign cancel_o = accept && host_write_i && reg_space && (reg_index == 6'h23) && host_wdata_i[0];

  // ===========================================================================
  // Admin bank
  // ===========================================================================

  logic admin_we;
  logic list_we;

  assign admin_we = accept && host_write_i && admin_reg && !pending_i && !admin_bad;
  assign list_we  = ram_wr_req_o && ram_gnt_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_q   <= GCL_PARAMS_RESET;
      written_q <= 1'b0;
    end else begin
      if (admin_we) begin
        unique case (reg_index)
          6'd0: begin
            admin_q.enable <= host_wdata_i[0];
            admin_q.gates  <= host_wdata_i[15:8];
          end
          6'd1: admin_q.len <= host_wdata_i[GCL_LEN_W-1:0];
          6'd2: admin_q.cycle <= host_wdata_i;
          6'd3: admin_q.ext <= host_wdata_i;
          6'd4: admin_q.base_ns <= host_wdata_i[SDR_NS_W-1:0];
          6'd5: admin_q.base_sec[31:0] <= host_wdata_i;
          6'd6: admin_q.base_sec[SDR_SEC_W-1:32] <= host_wdata_i[15:0];
          6'd7: admin_q.hold_adv <= host_wdata_i;
          6'd8: admin_q.release_adv <= host_wdata_i;
          default: begin
          end
        endcase
      end

      if (admin_we || list_we) begin
        written_q <= 1'b1;
      end else if (latch_i || (host_fence_i && !pending_i)) begin
        written_q <= 1'b0;
      end
    end
  end

  assign admin_o = admin_q;
  assign written_o = written_q;
  assign bad_bank_o = written_q && admin_q.enable &&
      ((admin_q.len == '0) || (admin_q.cycle < 32'(GCL_MIN_CYCLE)));

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) host_valid_i |-> (host_q == HOST_IDLE))
  else $error("sdr_gcl_host: access while one is open");

  a_oper_bank_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_wr_req_o |-> (host_addr_q[GCL_ADDR_W-1] != oper_bank_i))
  else $error("sdr_gcl_host: list write into the oper bank");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) host_done_o |=> !host_done_o)
  else $error("sdr_gcl_host: two answers in a row");
`endif

endmodule
