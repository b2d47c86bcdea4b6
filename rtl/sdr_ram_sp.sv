// =============================================================================
// sdr_ram_sp.sv : one-port RAM wrapper with macro tiling
// =============================================================================

module sdr_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    // 1: macro output only, 3: two registered multiplexer stages behind it
    parameter int unsigned READ_LATENCY = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // ===========================================================================
  // Macro choice
  // ===========================================================================

  localparam int unsigned BITS = WIDTH * DEPTH;
  localparam bit MACROS_ENABLED =
`ifdef SYNTHESIS
      1'b1;
`elsif SDR_RAM_MACROS
      1'b1;
`else
      1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ENABLED && (BITS > 4096);

  // deep arrays up to four macros wide use the 2,048 x 39 macro, other wide
  // words the 256-bit one
  localparam bit DEEP = (DEPTH >= 2048) && (WIDTH <= 4 * 39);
  localparam int unsigned MACRO_W = DEEP ? 39 : (WIDTH > 64) ? 256 : 32;
  localparam int unsigned MACRO_D = DEEP ? 2048 : 256;
  localparam int unsigned MACRO_A = $clog2(MACRO_D);
  localparam int unsigned COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (ROWS + GROUP - 1) / GROUP;

  if (READ_LATENCY != 1 && READ_LATENCY != 3) begin : g_bad_latency
    $error("sdr_ram_sp: READ_LATENCY must be 1 or 3");
  end

  if (USE_MACROS) begin : g_macro

    // =========================================================================
    // Macro array
    // =========================================================================

    logic [ROWS-1:0][COLS*MACRO_W-1:0] row_rdata;
    logic [COLS*MACRO_W-1:0] wdata_pad;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_q;

    assign wdata_pad = (COLS * MACRO_W)'(wdata_i);
    if (ROWS > 1) begin : g_row_sel
      assign row_sel = addr_i[ADDR_W-1-:ROW_W];
    end else begin : g_one_row
      assign row_sel = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        sdr_fakeram #(
            .BITS (MACRO_W),
            .DEPTH(MACRO_D)
        ) u_macro (
            .clk    (clk),
            .ce_in  (req_i && (row_sel == ROW_W'(r))),
            .we_in  (we_i),
            .addr_in(addr_i[MACRO_A-1:0]),
            .wd_in  (wdata_pad[c*MACRO_W+:MACRO_W]),
            .rd_out (row_rdata[r][c*MACRO_W+:MACRO_W])
        );
      end
    end

    always_ff @(posedge clk) begin
      row_q <= row_sel;
    end

    if (READ_LATENCY == 1) begin : g_lat1
      assign rdata_o = WIDTH'(row_rdata[row_q]);
    end else begin : g_lat3

      // two-level read multiplexer, groups of eight rows first
      logic [GROUPS-1:0][COLS*MACRO_W-1:0] group_q;
      logic [ROW_W-1:0] row_qq;
      logic [WIDTH-1:0] rdata_q;

      always_ff @(posedge clk) begin
        row_qq <= row_q;
        for (int g = 0; g < GROUPS; g++) begin
          group_q[g] <= '0;
          for (int k = 0; k < GROUP; k++) begin
            if ((g * GROUP + k < ROWS) && (row_q == ROW_W'(g * GROUP + k))) begin
              group_q[g] <= row_rdata[g*GROUP+k];
            end
          end
        end
        rdata_q <= WIDTH'(group_q[row_qq/ROW_W'(GROUP)]);
      end

      assign rdata_o = rdata_q;
    end

  end else begin : g_behav

    // =========================================================================
    // Behavioural array
    // =========================================================================

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // a cycle without a read leaves the output undefined, as on the macro
    always_ff @(posedge clk) begin
      if (req_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem[addr_i];
      end else begin
        rdata_q <= 'x;
      end
    end

    if (READ_LATENCY == 1) begin : g_lat1
      assign rdata_o = rdata_q;
    end else begin : g_lat3
      logic [1:0][WIDTH-1:0] pipe_q;
      always_ff @(posedge clk) begin
        pipe_q <= {pipe_q[0], rdata_q};
      end
      assign rdata_o = pipe_q[1];
    end

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) req_i |-> (32'(addr_i) < DEPTH))
  else $error("sdr_ram_sp: address %0d out of range", addr_i);
  a_known_ctl :
  assert property (@(posedge clk) !$isunknown(req_i))
  else $error("sdr_ram_sp: unknown request");
`endif

endmodule
