// =============================================================================
// sdr_buf_port.sv : cell data RAM and buffer port arbiter
// =============================================================================

module sdr_buf_port
  import sdr_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned NCTX = CFG.num_ctx
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // ingress writes
    input  logic                                        wr_valid_i,
    output logic                                        wr_ready_o,
    input  sdr_wr_beat_t                                wr_i,
    // read engine requests
    input  logic         [NCTX-1:0]                     rd_req_i,
    input  logic         [NCTX-1:0]                     rd_first_i,
    input  logic         [NCTX-1:0]                     rd_eof_i,
    input  logic         [NCTX-1:0][SDR_BUF_ADDR_W-1:0] rd_addr_i,
    input  logic         [NCTX-1:0][               4:0] rd_last_bytes_i,
    input  sdr_meta_t    [NCTX-1:0]                     rd_meta_i,
    output logic         [NCTX-1:0]                     rd_gnt_o,
    // read beats to egress
    output logic                                        rd_valid_o,
    output sdr_rd_beat_t                                rd_o
);

  // express contexts are the even ones, the CPU context included
  localparam int unsigned NEXP = (NCTX + 1) / 2;
  localparam int unsigned NPRE = NCTX / 2;
  localparam int unsigned DEPTH = SDR_NUM_CELLS * SDR_BEATS_PER_CELL;
  localparam int unsigned RAM_LATENCY = 3;

  function automatic logic [NCTX-1:0] even_mask();
    logic [NCTX-1:0] mask;
    for (int c = 0; c < NCTX; c++) begin
      mask[c] = (c % 2 == 0);
    end
    return mask;
  endfunction

  localparam logic [NCTX-1:0] EXP_MASK = even_mask();

  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Request levels
  // ===========================================================================

  logic [NEXP-1:0] first_req;
  logic [NEXP-1:0] other_req;
  logic [NPRE-1:0] pre_req;

  for (genvar i = 0; i < NEXP; i++) begin : g_exp_req
    assign first_req[i] = rd_req_i[2*i] && rd_first_i[2*i];
    assign other_req[i] = rd_req_i[2*i] && !rd_first_i[2*i];
  end

  for (genvar i = 0; i < NPRE; i++) begin : g_pre_req
    assign pre_req[i] = rd_req_i[2*i+1];
  end

  // ===========================================================================
  // Level choice
  // ===========================================================================

  // Express reads go ahead of a write, but a write held back for one cycle
  // takes the next one. Writes and express reads then share the port in
  // turn, because transmit MACs that take beats ahead of the wire let the
  // express engines request in every cycle for longer than a receive FIFO
  // covers. An accepted write owns the port in the next cycle.
  logic exp_any;
  logic first_go;
  logic other_go;
  logic wr_go;
  logic wr_held_q;
  logic pre_go;

  assign exp_any = (first_req != '0) || (other_req != '0);
  assign wr_ready_o = run_q && (!exp_any || wr_held_q);
  assign wr_go = wr_valid_i && wr_ready_o;
  assign first_go = !wr_go && (first_req != '0);
  assign other_go = !wr_go && (first_req == '0) && (other_req != '0);
  assign pre_go = !exp_any && !wr_go && (pre_req != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_held_q <= 1'b0;
    end else begin
      wr_held_q <= wr_valid_i && !wr_ready_o;
    end
  end

  // ===========================================================================
  // Round robin within each level
  // ===========================================================================

  logic [NEXP-1:0] first_gnt;
  logic [NEXP-1:0] other_gnt;
  logic [NPRE-1:0] pre_gnt;

  // the levels are chosen from the request vectors, so index and valid are unused
  /* verilator lint_off PINCONNECTEMPTY */
  sdr_rr_arb #(
      .N(NEXP)
  ) u_first_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (first_req),
      .take_i     (first_go),
      .gnt_o      (first_gnt),
      .gnt_idx_o  (),
      .gnt_valid_o()
  );

  sdr_rr_arb #(
      .N(NEXP)
  ) u_other_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (other_req),
      .take_i     (other_go),
      .gnt_o      (other_gnt),
      .gnt_idx_o  (),
      .gnt_valid_o()
  );

  sdr_rr_arb #(
      .N(NPRE)
  ) u_pre_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (pre_req),
      .take_i     (pre_go),
      .gnt_o      (pre_gnt),
      .gnt_idx_o  (),
      .gnt_valid_o()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  for (genvar i = 0; i < NEXP; i++) begin : g_exp_gnt
    assign rd_gnt_o[2*i] = (first_go && first_gnt[i]) || (other_go && other_gnt[i]);
  end

  for (genvar i = 0; i < NPRE; i++) begin : g_pre_gnt
    assign rd_gnt_o[2*i+1] = pre_go && pre_gnt[i];
  end

  // ===========================================================================
  // Granted read
  // ===========================================================================

  logic rd_go;
  logic [SDR_BUF_ADDR_W-1:0] sel_addr;
  logic [SDR_CTX_W-1:0] sel_ctx;
  logic sel_sof;
  logic sel_eof;
  logic [4:0] sel_last_bytes;

  assign rd_go = first_go || other_go || pre_go;

  // one-hot select keeps the context choice flat
  always_comb begin
    sel_addr = '0;
    sel_ctx = '0;
    sel_sof = 1'b0;
    sel_eof = 1'b0;
    sel_last_bytes = '0;
    for (int c = 0; c < NCTX; c++) begin
      if (rd_gnt_o[c]) begin
        sel_addr |= rd_addr_i[c];
        sel_ctx |= SDR_CTX_W'(c);
        sel_sof |= rd_first_i[c];
        sel_eof |= rd_eof_i[c];
        sel_last_bytes |= rd_last_bytes_i[c];
      end
    end
  end

  // ===========================================================================
  // RAM input stage
  // ===========================================================================

  // The data RAM is built from groups of eight 256 x 256 macros. Request and
  // write enable are registered once per group, so no single flop drives
  // the enables of all 64 macros. Each enable is qualified by its group, so
  // synthesis cannot merge the copies back into one flop.
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned GROUP_DEPTH = 8 * MACRO_DEPTH;
  localparam int unsigned GROUPS = DEPTH / GROUP_DEPTH;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned GROUP_A = $clog2(GROUP_DEPTH);

  if (GROUPS * GROUP_DEPTH != DEPTH || GROUPS < 2) begin : g_bad_groups
    $error("sdr_buf_port: the data RAM must split into whole macro groups");
  end

  logic [SDR_BUF_ADDR_W-1:0] access_addr;
  logic [GROUP_W-1:0] access_group;
  logic [GROUPS-1:0] ram_req_q;
  logic [GROUPS-1:0] ram_we_q;
  logic [GROUP_A-1:0] ram_addr_q;
  logic [SDR_BEAT_W-1:0] ram_wdata_q;
  logic [GROUPS-1:0][SDR_BEAT_W-1:0] group_rdata;

  assign access_addr  = wr_go ? wr_i.addr : sel_addr;
  assign access_group = access_addr[SDR_BUF_ADDR_W-1-:GROUP_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_req_q <= '0;
      ram_we_q  <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        ram_req_q[g] <= (wr_go || rd_go) && (access_group == GROUP_W'(g));
        ram_we_q[g]  <= wr_go && (access_group == GROUP_W'(g));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_go) begin
      ram_wdata_q <= wr_i.data;
    end
    if (wr_go || rd_go) begin
      ram_addr_q <= access_addr[GROUP_A-1:0];
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    sdr_ram_sp #(
        .WIDTH       (SDR_BEAT_W),
        .DEPTH       (GROUP_DEPTH),
        .READ_LATENCY(1)
    ) u_data_ram (
        .clk    (clk),
        .req_i  (ram_req_q[g]),
        .we_i   (ram_we_q[g]),
        .addr_i (ram_addr_q),
        .wdata_i(ram_wdata_q),
        .rdata_o(group_rdata[g])
    );
  end

  // ===========================================================================
  // Read multiplexer
  // ===========================================================================

  // The row within a group is chosen in the wrapper behind the macros and
  // registered here, and the group is chosen in the next stage.
  logic [GROUP_W-1:0] ram_group_q;
  logic [GROUP_W-1:0] read_group_q;
  logic [GROUP_W-1:0] mux_group_q;
  logic [GROUPS-1:0][SDR_BEAT_W-1:0] group_data_q;
  logic [SDR_BEAT_W-1:0] ram_rdata;

  always_ff @(posedge clk) begin
    ram_group_q  <= access_group;
    read_group_q <= ram_group_q;
    mux_group_q  <= read_group_q;
    group_data_q <= group_rdata;
    ram_rdata    <= group_data_q[mux_group_q];
  end

  // ===========================================================================
  // Beat tags alongside the RAM
  // ===========================================================================

  typedef struct packed {
    logic [SDR_CTX_W-1:0] ctx;
    logic sof;
    logic eof;
    logic [4:0] last_bytes;
  } tag_t;

  logic [RAM_LATENCY:0] tag_valid_q;
  tag_t [RAM_LATENCY:0] tag_q;
  sdr_meta_t [RAM_LATENCY:1] meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[RAM_LATENCY-1:0], rd_go};
    end
  end

  // The frame record is picked up one cycle after the grant, off the path
  // of the arbiter. The engine keeps it until well after the first beat.
  always_ff @(posedge clk) begin
    tag_q[0] <= '{ctx: sel_ctx, sof: sel_sof, eof: sel_eof, last_bytes: sel_last_bytes};
    for (int s = 1; s <= RAM_LATENCY; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
    meta_q[1] <= rd_meta_i[tag_q[0].ctx];
    for (int s = 2; s <= RAM_LATENCY; s++) begin
      meta_q[s] <= meta_q[s-1];
    end
  end

  assign rd_valid_o = tag_valid_q[RAM_LATENCY];
  assign rd_o = '{
          ctx: tag_q[RAM_LATENCY].ctx,
          sof: tag_q[RAM_LATENCY].sof,
          eof: tag_q[RAM_LATENCY].eof,
          last_bytes: tag_q[RAM_LATENCY].last_bytes,
          data: ram_rdata,
          meta: meta_q[RAM_LATENCY]
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_group :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ram_req_q))
  else $error("sdr_buf_port: two macro groups accessed in one cycle");
  a_write_in_group :
  assert property (@(posedge clk) disable iff (!rst_n) (ram_we_q & ~ram_req_q) == '0)
  else $error("sdr_buf_port: write enable outside the accessed group");
  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_gnt_o))
  else $error("sdr_buf_port: more than one read granted");
  a_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) wr_go |-> rd_gnt_o == '0)
  else $error("sdr_buf_port: write and read in one cycle");
  a_first_beat_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_req != '0 && !wr_go |-> (rd_gnt_o & rd_req_i & rd_first_i & EXP_MASK) != '0)
  else $error("sdr_buf_port: express first beat not served first");
  a_express_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_any && !wr_held_q |-> !wr_ready_o && (rd_gnt_o != '0))
  else $error("sdr_buf_port: express read waiting behind another access");
  a_write_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i && !wr_ready_o |=> wr_ready_o)
  else $error("sdr_buf_port: write held back two cycles in a row");
  a_express_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) exp_any && wr_go |=> !(exp_any && wr_go))
  else $error("sdr_buf_port: express read held back two cycles in a row");
  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_i != '0 |-> rd_go || wr_go)
  else $error("sdr_buf_port: port idle with a read pending");
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(
      wr_i
  ))
  else $error("sdr_buf_port: write withdrawn or changed while waiting");
  a_wr_addr :
  assert property (@(posedge clk) disable iff (!rst_n) wr_go |-> 32'(wr_i.addr) < DEPTH)
  else $error("sdr_buf_port: write address out of range");
`endif

endmodule
