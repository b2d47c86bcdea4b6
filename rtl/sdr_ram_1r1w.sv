// =============================================================================
// sdr_ram_1r1w.sv : small one-read one-write RAM
// =============================================================================

module sdr_ram_1r1w #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 32,
    // map to 64 x 64 register file macros in synthesis, in rows of 64 words
    parameter  bit          REGFILE = 1'b0,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  localparam bit MACROS_ENABLED =
`ifdef SYNTHESIS
      1'b1;
`elsif SDR_RAM_MACROS
      1'b1;
`else
      1'b0;
`endif

  localparam int unsigned TILE_D = 64;
  localparam bit USE_MACROS = MACROS_ENABLED && REGFILE;

  // No one-port macro can serve a read and a write in one cycle, so this
  // wrapper stays in flops or on the two-port register file macros.
  if (WIDTH * DEPTH > 4096 && !REGFILE) begin : g_too_big
    $error("sdr_ram_1r1w: over 4,096 bits in flops, use sdr_ram_sp or REGFILE");
  end
  if (REGFILE && (DEPTH > TILE_D) && (DEPTH % TILE_D != 0)) begin : g_too_deep
    $error("sdr_ram_1r1w: a deep register file is a whole number of 64-word rows");
  end

  if (USE_MACROS) begin : g_macro
    // =========================================================================
    // Register file macros, one per 64 bits of width and 64 words of depth
    // =========================================================================

    localparam int unsigned TILE_W = 64;
    localparam int unsigned TILE_A = $clog2(TILE_D);
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [COLS*TILE_W-1:0] wdata_pad;
    logic [ROWS-1:0][COLS*TILE_W-1:0] rdata_pad;
    logic [ROW_W-1:0] wrow;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] rrow_q;

    assign wdata_pad = (COLS * TILE_W)'(wdata_i);

    if (ROWS > 1) begin : g_rows
      assign wrow = ROW_W'(waddr_i >> TILE_A);
      assign rrow = ROW_W'(raddr_i >> TILE_A);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    // the row of a read is registered with it and picks the macro output
    always_ff @(posedge clk) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (re_i && (rrow == ROW_W'(r))),
            .raddr_in (TILE_A'(raddr_i)),
            .rdata_out(rdata_pad[r][c*TILE_W+:TILE_W]),
            .wclk     (clk),
            .wen_in   (we_i && (wrow == ROW_W'(r))),
            .waddr_in (TILE_A'(waddr_i)),
            .wdata_in (wdata_pad[c*TILE_W+:TILE_W]),
            .wmask_in ('1)
        );
      end
    end

    assign rdata_o = WIDTH'(rdata_pad[rrow_q]);
  end else begin : g_flops
    // =========================================================================
    // Flop array
    // =========================================================================

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // a read of the address written in the same cycle returns the old word
    always_ff @(posedge clk) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The range is checked from the second clock edge on. Before the first
  // reset edge an owner's pointers hold their random initial value, which
  // can lie past a depth that is not a power of two.
  a_waddr_range :
  assert property (@(posedge clk) 1'b1 |=> !we_i || (32'(waddr_i) < DEPTH))
  else $error("sdr_ram_1r1w: write address out of range");
  a_raddr_range :
  assert property (@(posedge clk) 1'b1 |=> !re_i || (32'(raddr_i) < DEPTH))
  else $error("sdr_ram_1r1w: read address out of range");
`endif

endmodule
