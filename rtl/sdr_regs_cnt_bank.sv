// =============================================================================
// sdr_regs_cnt_bank.sv : one port's 64-bit counters in a one-port RAM
// =============================================================================

module sdr_regs_cnt_bank
  import sdr_pkg::*;
#(
    parameter  int unsigned NLANES = 15,
    localparam int unsigned WORDS  = 16,
    localparam int unsigned WORD_W = 2 * SDR_CNT_W,
    localparam int unsigned ID_W   = 5
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    output logic                                    init_done_o,
    // events of this port, at most one per lane and cycle
    input  logic [       NLANES-1:0]                evt_valid_i,
    input  logic [       NLANES-1:0][     ID_W-1:0] evt_id_i,
    input  logic [       NLANES-1:0][SDR_LEN_W-1:0] evt_bytes_i,
    // host read of one word, one request outstanding
    input  logic                                    rd_req_i,
    input  logic [$clog2(WORDS)-1:0]                rd_word_i,
    output logic                                    rd_rsp_valid_o,
    output logic [       WORD_W-1:0]                rd_data_o
);

  localparam int unsigned WORD_A = $clog2(WORDS);
  localparam int unsigned IDS = 2 * WORDS;

  // A word holds counters 2w (bits 63:0) and 2w + 1 (bits 127:64). A frame
  // event names the frame counter of a pair, and its bytes go to the next id.
  localparam logic [IDS-1:0] IDS_USED = 32'h03FF_FE1F;
  localparam logic [IDS-1:0] IDS_BYTES = 32'h0000_000A;

  // Pending increments are sized for every lane hitting one counter in
  // every cycle of the longest service interval: 16 words served once per
  // read slot, a slot every 2 cycles and at most every other slot taken by
  // a host read, so 64 cycles plus the 4-cycle pipeline.
  localparam int unsigned SERVICE_CYCLES = 4 * WORDS + 4;
  localparam int unsigned COUNT_W = $clog2(NLANES * SERVICE_CYCLES + 1);
  localparam int unsigned BYTES_W = $clog2(NLANES * SERVICE_CYCLES * (2 ** SDR_LEN_W) + 1);

  // ===========================================================================
  // Pending increments per counter
  // ===========================================================================

  logic [IDS-1:0][BYTES_W-1:0] pend_q;
  logic [IDS-1:0][BYTES_W-1:0] pend_inc;
  logic [WORDS-1:0] word_pend;
  logic take;
  logic [WORD_A-1:0] take_word;

  always_comb begin
    pend_inc = '0;
    for (int id = 0; id < IDS; id++) begin
      for (int l = 0; l < NLANES; l++) begin
        if (IDS_BYTES[id]) begin
          if (evt_valid_i[l] && (evt_id_i[l] == ID_W'(id - 1))) begin
            pend_inc[id] = pend_inc[id] + BYTES_W'(evt_bytes_i[l]);
          end
        end else if (IDS_USED[id]) begin
          if (evt_valid_i[l] && (evt_id_i[l] == ID_W'(id))) begin
            pend_inc[id] = pend_inc[id] + BYTES_W'(1);
          end
        end
      end
    end
  end

  for (genvar id = 0; id < IDS; id++) begin : g_pend
    if (IDS_USED[id]) begin : g_used
      localparam int unsigned PEND_W = IDS_BYTES[id] ? BYTES_W : COUNT_W;
      logic [PEND_W-1:0] count_q;
      logic [PEND_W:0] next;
      logic cleared;

      assign cleared = take && (take_word == WORD_A'(id / 2));
      assign next = (cleared ? '0 : {1'b0, count_q}) + (PEND_W + 1)'(pend_inc[id]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
        end else begin
          count_q <= next[PEND_W-1:0];
        end
      end

      assign pend_q[id] = BYTES_W'(count_q);

`ifndef SYNTHESIS
      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n) !next[PEND_W])
      else $error("sdr_regs_cnt_bank: pending increment of id %0d overflowed", id);
`endif
    end else begin : g_unused
      assign pend_q[id] = '0;
    end
  end

  for (genvar w = 0; w < WORDS; w++) begin : g_word_pend
    assign word_pend[w] = (pend_q[2*w] != '0) || (pend_q[2*w+1] != '0);
  end

  // ===========================================================================
  // Slots: zero sweep, then a read slot and a write slot in turn
  // ===========================================================================

  logic sweep_q;
  logic [WORD_A-1:0] sweep_word_q;
  logic write_slot_q;
  logic host_pend_q;
  logic [WORD_A-1:0] host_word_q;
  logic [3:1] rmw_q;
  logic host_rd_q;
  logic [WORD_A-1:0] rmw_word_q;
  logic [WORD_A-1:0] wr_word_q;
  logic [1:0][BYTES_W-1:0] inc_q;
  logic [WORD_W-1:0] data_q;
  logic [WORD_W-1:0] sum_q;
  logic [WORDS-1:0] arb_req;
  logic [WORDS-1:0] arb_gnt;
  logic arb_valid;
  logic read_slot;
  logic host_issue;

  logic ram_req;
  logic ram_we;
  logic [WORD_A-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;

  assign read_slot = !sweep_q && !write_slot_q;
  assign host_issue = read_slot && host_pend_q;

  // the word read one slot ago is written back only after this slot
  assign arb_req = word_pend & ~((rmw_q[2] ? WORDS'(1) : '0) << rmw_word_q);
  assign take = read_slot && !host_pend_q && arb_valid;

  sdr_rr_arb #(
      .N(WORDS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (arb_req),
      .take_i     (take),
      .gnt_o      (arb_gnt),
      .gnt_idx_o  (take_word),
      .gnt_valid_o(arb_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q      <= 1'b1;
      sweep_word_q <= '0;
      write_slot_q <= 1'b0;
      host_pend_q  <= 1'b0;
      rmw_q        <= '0;
      host_rd_q    <= 1'b0;
    end else begin
      if (sweep_q) begin
        sweep_word_q <= sweep_word_q + WORD_A'(1);
        if (sweep_word_q == WORD_A'(WORDS - 1)) begin
          sweep_q <= 1'b0;
        end
      end else begin
        write_slot_q <= !write_slot_q;
      end
      if (rd_req_i) begin
        host_pend_q <= 1'b1;
      end else if (host_issue) begin
        host_pend_q <= 1'b0;
      end
      rmw_q     <= {rmw_q[2:1], take};
      host_rd_q <= host_issue;
    end
  end

  // read, add with the carry selected into the high half, write back
  logic [WORD_W-1:0] sum;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      logic [32:0] low;
      logic [31:0] high;
      low = {1'b0, data_q[h*SDR_CNT_W+:32]} + 33'(inc_q[h]);
      high = data_q[h*SDR_CNT_W+32+:32];
      sum[h*SDR_CNT_W+:SDR_CNT_W] = {low[32] ? high + 32'd1 : high, low[31:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (rd_req_i) begin
      host_word_q <= rd_word_i;
    end
    if (take) begin
      rmw_word_q <= take_word;
      inc_q[0]   <= pend_q[2*take_word];
      inc_q[1]   <= pend_q[2*take_word+1];
    end
    data_q <= ram_rdata;
    if (rmw_q[2]) begin
      wr_word_q <= rmw_word_q;
      sum_q     <= sum;
    end
  end

  assign ram_req = sweep_q || rmw_q[3] || host_issue || take;
  assign ram_we = sweep_q || rmw_q[3];
  assign ram_addr = sweep_q ? sweep_word_q : rmw_q[3] ? wr_word_q : host_issue ? host_word_q : take_word;
  assign ram_wdata = sweep_q ? '0 : sum_q;

  sdr_ram_sp #(
      .WIDTH       (WORD_W),
      .DEPTH       (WORDS),
      .READ_LATENCY(1)
  ) u_ram (
      .clk    (clk),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // host read data, registered once more
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rsp_valid_o <= 1'b0;
    end else begin
      rd_rsp_valid_o <= host_rd_q;
    end
  end

  always_ff @(posedge clk) begin
    if (host_rd_q) begin
      rd_data_o <= ram_rdata;
    end
  end

  assign init_done_o = !sweep_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_write_in_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_q[3] |-> write_slot_q)
  else $error("sdr_regs_cnt_bank: write outside its slot");
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sweep_q, rmw_q[3], host_issue, take}
  ))
  else $error("sdr_regs_cnt_bank: two RAM accesses in one cycle");
  a_one_host_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_i |-> !host_pend_q && !host_rd_q)
  else $error("sdr_regs_cnt_bank: second host read while one is outstanding");
  a_rmw_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> !take)
  else $error("sdr_regs_cnt_bank: two read-modify-writes in two cycles");
  a_gnt_used :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> arb_gnt[take_word])
  else $error("sdr_regs_cnt_bank: grant index mismatch");
`endif

endmodule
