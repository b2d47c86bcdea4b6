// =============================================================================
// sdr_gcl_list.sv : list RAM, its port and the admin refill
// =============================================================================

module sdr_gcl_list
  import sdr_pkg::*;
  import sdr_gcl_pkg::*;
#(
    parameter int unsigned NWALK = 2
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        oper_bank_i,
    // walkers, in priority order
    input  logic       [     NWALK-1:0]                 walk_rd_req_i,
    input  logic       [     NWALK-1:0][GCL_ADDR_W-1:0] walk_rd_addr_i,
    output logic       [     NWALK-1:0]                 walk_rd_gnt_o,
    // host list words
    input  logic                                        host_rd_req_i,
    input  logic                                        host_wr_req_i,
    input  logic       [GCL_ADDR_W-1:0]                 host_addr_i,
    input  gcl_entry_t                                  host_entry_i,
    output logic                                        host_gnt_o,
    // seek and close search, both in the oper bank
    input  logic                                        seek_rd_req_i,
    input  logic       [ GCL_IDX_W-1:0]                 seek_rd_idx_i,
    output logic                                        seek_rd_gnt_o,
    input  logic                                        search_rd_req_i,
    input  logic       [ GCL_IDX_W-1:0]                 search_rd_idx_i,
    output logic                                        search_rd_gnt_o,
    // refill of the admin bank from the new oper bank after a takeover
    input  logic                                        refill_i,
    output logic                                        refill_done_o,
    // each oper entry as the refill reads it, on rdata_o
    output logic                                        refill_valid_o,
    output logic       [ GCL_IDX_W-1:0]                 refill_idx_o,
    output gcl_entry_t                                  rdata_o
);

  typedef enum logic [1:0] {
    COPY_IDLE,
    COPY_READ,
    COPY_WRITE,
    COPY_CLEAR
  } copy_state_e;

  copy_state_e copy_q;
  logic [GCL_IDX_W-1:0] copy_idx_q;
  gcl_entry_t copy_data_q;
  logic copy_first_q;
  logic clear_bank_q;

  logic copy_rd_req;
  logic copy_wr_req;
  logic host_req;

  logic ram_req;
  logic ram_we;
  logic [GCL_ADDR_W-1:0] ram_addr;
  gcl_entry_t ram_wdata;
  gcl_entry_t ram_rdata;

  // ===========================================================================
  // Port arbitration
  // ===========================================================================

  // Priority: walkers, host, seek, refill, search. Walkers read about once
  // per list entry and stop while the seek runs, so the refill keeps most
  // cycles and the search takes what is left. List words wait for the clear
  // after reset, which ends long before the core reports ready.

  localparam int unsigned G_HOST = NWALK;
  localparam int unsigned G_COPY = NWALK + 1;
  localparam int unsigned G_SEARCH = NWALK + 2;
  localparam int unsigned G_SEEK = NWALK + 3;
  localparam int unsigned NGNT = NWALK + 4;

  logic [NGNT-1:0] gnt;
  logic walk_any;

  assign host_req = (host_rd_req_i || host_wr_req_i) && (copy_q != COPY_CLEAR);

  always_comb begin
    gnt = '0;
    walk_any = 1'b0;
    for (int w = 0; w < NWALK; w++) begin
      if (walk_rd_req_i[w] && !walk_any) begin
        gnt[w]   = 1'b1;
        walk_any = 1'b1;
      end
    end
    if (!walk_any) begin
      if (host_req) begin
        gnt[G_HOST] = 1'b1;
      end else if (seek_rd_req_i) begin
        gnt[G_SEEK] = 1'b1;
      end else if (copy_rd_req || copy_wr_req) begin
        gnt[G_COPY] = 1'b1;
      end else if (search_rd_req_i) begin
        gnt[G_SEARCH] = 1'b1;
      end
    end
  end

  assign walk_rd_gnt_o = gnt[NWALK-1:0];
  assign host_gnt_o = gnt[G_HOST];
  assign seek_rd_gnt_o = gnt[G_SEEK];
  assign search_rd_gnt_o = gnt[G_SEARCH];

  always_comb begin
    ram_req   = |gnt;
    ram_we    = 1'b0;
    ram_addr  = walk_rd_addr_i[0];
    ram_wdata = host_entry_i;
    for (int w = 1; w < NWALK; w++) begin
      if (gnt[w]) begin
        ram_addr = walk_rd_addr_i[w];
      end
    end
    if (gnt[G_HOST]) begin
      ram_addr = host_addr_i;
      ram_we   = host_wr_req_i;
    end
    if (gnt[G_COPY]) begin
      ram_we = copy_wr_req;
      ram_addr = copy_wr_req ? {!oper_bank_i, copy_idx_q} : {oper_bank_i, copy_idx_q};
      ram_wdata = copy_first_q ? ram_rdata : copy_data_q;
      if (copy_q == COPY_CLEAR) begin
        ram_addr  = {clear_bank_q, copy_idx_q};
        ram_wdata = '0;
      end
    end
    if (gnt[G_SEARCH]) begin
      ram_addr = {oper_bank_i, search_rd_idx_i};
    end
    if (gnt[G_SEEK]) begin
      ram_addr = {oper_bank_i, seek_rd_idx_i};
    end
  end

  sdr_ram_sp #(
      .WIDTH($bits(gcl_entry_t)),
      .DEPTH(GCL_DEPTH)
  ) u_ram (
      .clk    (clk),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign rdata_o = ram_rdata;

  // ===========================================================================
  // Refill and clear
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= COPY_CLEAR;
      copy_idx_q <= '0;
      copy_first_q <= 1'b0;
      clear_bank_q <= 1'b0;
    end else begin
      unique case (copy_q)
        COPY_IDLE: begin
          if (refill_i) begin
            copy_q <= COPY_READ;
            copy_idx_q <= '0;
          end
        end
        COPY_READ: begin
          if (gnt[G_COPY]) begin
            copy_q <= COPY_WRITE;
            copy_first_q <= 1'b1;
          end
        end
        // both banks are cleared once after reset, so lists read empty
        COPY_CLEAR: begin
          if (gnt[G_COPY]) begin
            copy_idx_q <= copy_idx_q + 1'b1;
            if (copy_idx_q == '1) begin
              clear_bank_q <= 1'b1;
              if (clear_bank_q) begin
                copy_q <= COPY_IDLE;
              end
            end
          end
        end
        default: begin
          copy_first_q <= 1'b0;
          if (gnt[G_COPY]) begin
            copy_idx_q <= copy_idx_q + 1'b1;
            copy_q <= (copy_idx_q == '1) ? COPY_IDLE : COPY_READ;
          end
        end
      endcase
    end
  end

  // the entry read waits here while the port serves others
  always_ff @(posedge clk) begin
    if (copy_first_q) begin
      copy_data_q <= ram_rdata;
    end
  end

  assign copy_rd_req   = (copy_q == COPY_READ);
  assign copy_wr_req   = (copy_q == COPY_WRITE) || (copy_q == COPY_CLEAR);
  assign refill_done_o = (copy_q == COPY_WRITE) && gnt[G_COPY] && (copy_idx_q == '1);
  assign refill_valid_o = copy_first_q;
  assign refill_idx_o = copy_idx_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt))
  else $error("sdr_gcl_list: two grants in one cycle");

  a_refill_idle :
  assert property (@(posedge clk) disable iff (!rst_n) refill_i |-> (copy_q == COPY_IDLE))
  else $error("sdr_gcl_list: takeover while the refill runs");
`endif

endmodule
