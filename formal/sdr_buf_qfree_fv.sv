// =============================================================================
// sdr_buf_qfree_fv.sv : free queue-entry proof harness for sdr_buf_qfree
// =============================================================================

module sdr_buf_qfree_fv
  import sdr_pkg::*;
#(
    parameter int unsigned CACHE_DEPTH = 2,
    parameter int unsigned RET_DEPTH   = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    take,
    input logic                    enq_busy,
    input logic                    ret_valid,
    input logic [SDR_QENTRY_W-1:0] ret,
    input logic                    slot,
    input logic                    user_req,
    input logic                    user_we,
    input logic [SDR_QENTRY_W-1:0] user_addr,
    input logic [SDR_QENTRY_W-1:0] user_wdata
);

  localparam int unsigned NENT = SDR_NUM_QENTRIES;
  localparam int unsigned QE_W = SDR_QENTRY_W;
  localparam int unsigned CNT_W = SDR_QENTRY_W + 1;

  // the proof's own package copy is cut down to a few entries
  if ((NENT > 8) || (QE_W != $clog2(NENT))) begin : g_size
    $error("sdr_buf_qfree_fv: package not reduced, %0d entries", NENT);
  end

  logic ent_valid;
  logic [QE_W-1:0] ent;
  logic ret_room;
  logic free_req;
  logic free_we;
  logic [QE_W-1:0] free_addr;
  logic [QE_W-1:0] free_wdata;
  logic [QE_W-1:0] rdata;
  logic [CNT_W-1:0] free_count;

  sdr_buf_qfree #(
      .CACHE_DEPTH(CACHE_DEPTH),
      .RET_DEPTH  (RET_DEPTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ent_valid_o (ent_valid),
      .ent_o       (ent),
      .ent_take_i  (take),
      .enq_busy_i  (enq_busy),
      .ret_valid_i (ret_valid),
      .ret_i       (ret),
      .ret_room_o  (ret_room),
      .slot_i      (slot),
      .ram_req_o   (free_req),
      .ram_we_o    (free_we),
      .ram_addr_o  (free_addr),
      .ram_wdata_o (free_wdata),
      .ram_rdata_i (rdata),
      .free_count_o(free_count)
  );

  // ===========================================================================
  // Next-entry RAM, shared with the queue user
  // ===========================================================================

  // The free list owns the port in a slot. Otherwise the queues may read any
  // entry and write the next field of an entry they hold.
  logic ram_req;
  logic ram_we;
  logic [QE_W-1:0] ram_addr;
  logic [QE_W-1:0] ram_wdata;

  assign ram_req   = slot ? free_req : user_req;
  assign ram_we    = slot ? free_we : user_we;
  assign ram_addr  = slot ? free_addr : user_addr;
  assign ram_wdata = slot ? free_wdata : user_wdata;

  sdr_ram_sp #(
      .WIDTH       (QE_W),
      .DEPTH       (NENT),
      .READ_LATENCY(1)
  ) u_next_ram (
      .clk    (clk),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(rdata)
  );

  // ===========================================================================
  // Entries in use
  // ===========================================================================

  logic [NENT-1:0] used_q;
  logic [CNT_W:0] used_count;
  logic ret_room_q;
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q  <= 1'b1;
    ret_room_q <= ret_room;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else begin
      for (int index = 0; index < NENT; index++) begin
        if (take && (32'(ent) == index)) begin
          used_q[index] <= 1'b1;
        end else if (ret_valid && (32'(ret) == index)) begin
          used_q[index] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    used_count = '0;
    for (int index = 0; index < NENT; index++) begin
      used_count = used_count + (CNT_W + 1)'(used_q[index]);
    end
  end

  // ===========================================================================
  // User behaviour
  // ===========================================================================

  // The queue manager takes an entry only from a busy enqueue engine, returns
  // an entry it holds once, through a dequeue accepted while there was room,
  // and uses the RAM itself in every take and return cycle.
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (started_q && rst_n) begin
      if (take) begin
        assume (ent_valid && enq_busy && !slot);
      end
      if (ret_valid) begin
        assume ((32'(ret) < NENT) && used_q[ret] && ret_room_q && !slot && !take);
      end
      if (!slot && user_req && user_we) begin
        assume ((32'(user_addr) < NENT) && used_q[user_addr]);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_n) begin
      // an entry handed out is free
      if (take) begin
        assert ((32'(ent) < NENT) && !used_q[ent]);
      end
      // the free list touches the RAM only in its slot and writes only free
      // entries
      if (free_req) begin
        assert (slot);
      end
      if (free_req && free_we) begin
        assert ((32'(free_addr) < NENT) && !used_q[free_addr]);
      end
      // free plus used entries is the entry count
      assert (32'(free_count) + 32'(used_count) == NENT);
    end
  end

endmodule
