// =============================================================================
// sdr_frer_gen.sv : FRER map and sequence generator tables
// =============================================================================

module sdr_frer_gen
  import sdr_pkg::*;
  import sdr_frer_pkg::*;
#(
    parameter sdr_cfg_t CFG = SDR_CFG_ZONE,
    localparam int unsigned HANDLE_W = $clog2(CFG.num_handles),
    localparam int unsigned GEN_W = $clog2(CFG.num_seqgen)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // initial sweep
    input  logic                      sweep_i,
    input  logic      [ HANDLE_W-1:0] init_index_i,
    // map read of a descriptor as it is taken, and its word a cycle later
    input  logic                      take_i,
    input  logic      [ HANDLE_W-1:0] handle_i,
    input  logic                      map_cycle_i,
    output frer_map_t                 map_word_o,
    // host reads
    input  logic                      host_map_i,
    input  logic                      host_gen_i,
    input  logic      [ HANDLE_W-1:0] host_index_i,
    // commit reads and writes at the staged index
    input  logic                      cm_map_read_i,
    input  logic                      cm_map_write_i,
    input  frer_map_t                 cm_map_i,
    input  logic                      cm_gen_write_i,
    input  logic      [ HANDLE_W-1:0] cm_index_i,
    input  logic      [SDR_SEQ_W-1:0] cm_seq_i,
    // raw read data for the host and the commit
    output frer_map_t                 map_rdata_o,
    output logic      [SDR_SEQ_W-1:0] gen_rdata_o,
    // number of the descriptor in the cycle after its generator read
    output logic      [SDR_SEQ_W-1:0] number_o,
    // number given to the frame in stage b
    input  logic                      step_i,
    input  logic      [    GEN_W-1:0] step_gen_i,
    input  logic      [SDR_SEQ_W-1:0] step_seq_i
);

  localparam int unsigned HANDLES = CFG.num_handles;
  localparam int unsigned GENS = CFG.num_seqgen;
  localparam int unsigned MAP_W = $bits(frer_map_t);

  // ===========================================================================
  // Map
  // ===========================================================================

  logic map_req;
  logic map_we;
  logic [HANDLE_W-1:0] map_addr;
  logic [MAP_W-1:0] map_wdata;
  logic [MAP_W-1:0] map_rdata;

  always_comb begin
    map_req   = 1'b0;
    map_we    = 1'b0;
    map_addr  = handle_i;
    map_wdata = '0;
    if (sweep_i) begin
      map_req  = 1'b1;
      map_we   = 1'b1;
      map_addr = init_index_i;
    end else if (take_i) begin
      map_req = 1'b1;
    end else if (host_map_i) begin
      map_req  = 1'b1;
      map_addr = host_index_i;
    end else if (cm_map_read_i || cm_map_write_i) begin
      map_req   = 1'b1;
      map_we    = cm_map_write_i;
      map_addr  = cm_index_i;
      map_wdata = cm_map_i;
    end
  end

  sdr_ram_sp #(
      .WIDTH       (MAP_W),
      .DEPTH       (HANDLES),
      .READ_LATENCY(1)
  ) u_map (
      .clk    (clk),
      .req_i  (map_req),
      .we_i   (map_we),
      .addr_i (map_addr),
      .wdata_i(map_wdata),
      .rdata_o(map_rdata)
  );

  assign map_rdata_o = frer_map_t'(map_rdata);
  assign map_word_o  = map_cycle_i ? frer_map_t'(map_rdata) : '0;

  // ===========================================================================
  // Sequence generators
  // ===========================================================================

  // A number given in the cycle of the next descriptor's read is forwarded
  // from the write.
  logic read_gen;
  logic gen_re;
  logic [GEN_W-1:0] gen_raddr;
  logic gen_we;
  logic [GEN_W-1:0] gen_waddr;
  logic [SDR_SEQ_W-1:0] gen_wdata;
  logic gen_fwd_q;
  logic [SDR_SEQ_W-1:0] gen_fwd_data_q;

  assign read_gen = map_word_o.gen_en;
  assign gen_re = read_gen || host_gen_i;
  assign gen_raddr = read_gen ? map_word_o.gen : host_index_i[GEN_W-1:0];

  always_comb begin
    gen_we    = 1'b0;
    gen_waddr = step_gen_i;
    gen_wdata = step_seq_i + SDR_SEQ_W'(1);
    if (sweep_i) begin
      gen_we    = 1'b1;
      gen_waddr = init_index_i[GEN_W-1:0];
      gen_wdata = '0;
    end else if (cm_gen_write_i) begin
      gen_we    = 1'b1;
      gen_waddr = cm_index_i[GEN_W-1:0];
      gen_wdata = cm_seq_i;
    end else if (step_i) begin
      gen_we = 1'b1;
    end
  end

  sdr_ram_1r1w #(
      .WIDTH(SDR_SEQ_W),
      .DEPTH(GENS)
  ) u_gen (
      .clk    (clk),
      .we_i   (gen_we),
      .waddr_i(gen_waddr),
      .wdata_i(gen_wdata),
      .re_i   (gen_re),
      .raddr_i(gen_raddr),
      .rdata_o(gen_rdata_o)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_fwd_q <= 1'b0;
    end else begin
      gen_fwd_q <= read_gen && gen_we && (gen_waddr == gen_raddr);
    end
  end

  always_ff @(posedge clk) begin
    gen_fwd_data_q <= gen_wdata;
  end

  assign number_o = gen_fwd_q ? gen_fwd_data_q : gen_rdata_o;

endmodule
