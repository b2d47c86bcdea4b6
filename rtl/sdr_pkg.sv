// =============================================================================
// sdr_pkg.sv : Schedar-TSN sizes, configuration and unit structs
// =============================================================================

package sdr_pkg;

  // ===========================================================================
  // Fixed widths
  // ===========================================================================

  // port and context space, sized for the larger (zone) build
  localparam int unsigned SDR_MAX_PORTS = 11;
  localparam int unsigned SDR_MAX_MAC_PORTS = 10;
  localparam int unsigned SDR_PORT_W = 4;
  localparam int unsigned SDR_MAX_CTX = 21;
  localparam int unsigned SDR_CTX_W = 5;
  localparam int unsigned SDR_NUM_CLASSES = 8;
  localparam int unsigned SDR_CLASS_W = 3;
  localparam int unsigned SDR_MAX_QUEUES = SDR_MAX_PORTS * SDR_NUM_CLASSES;
  localparam int unsigned SDR_QUEUE_W = 7;

  // shared buffer
  localparam int unsigned SDR_NUM_CELLS = 8192;
  localparam int unsigned SDR_CELL_W = 13;
  localparam int unsigned SDR_CELL_BYTES = 64;
  localparam int unsigned SDR_BEAT_BYTES = 32;
  localparam int unsigned SDR_BEAT_W = 256;
  localparam int unsigned SDR_BEATS_PER_CELL = 2;
  localparam int unsigned SDR_BUF_ADDR_W = 14;
  localparam int unsigned SDR_CELL_CNT_W = 14;
  localparam int unsigned SDR_NUM_QENTRIES = 8192;
  localparam int unsigned SDR_QENTRY_W = 13;

  // frames at the MAC client interface (no FCS)
  localparam int unsigned SDR_MAC_DATA_W = 64;
  localparam int unsigned SDR_MAC_KEEP_W = 8;
  localparam int unsigned SDR_LEN_W = 12;
  localparam int unsigned SDR_NCELL_W = 6;
  localparam int unsigned SDR_MIN_FRAME = 60;
  localparam int unsigned SDR_MAX_FRAME = 2048;
  localparam int unsigned SDR_WIRE_OVERHEAD = 24;

  // header fields
  localparam int unsigned SDR_MAC_W = 48;
  localparam int unsigned SDR_VID_W = 12;
  localparam int unsigned SDR_PCP_W = 3;
  localparam int unsigned SDR_ETYPE_W = 16;
  localparam int unsigned SDR_SEQ_W = 16;
  localparam int unsigned SDR_HANDLE_W = 9;
  localparam int unsigned SDR_COOKIE_W = 16;
  localparam logic [15:0] SDR_TPID_CTAG = 16'h8100;
  localparam logic [15:0] SDR_ETYPE_PTP = 16'h88F7;
  localparam logic [15:0] SDR_RTAG_ETYPE_DEFAULT = 16'hF1C1;
  localparam int unsigned SDR_VLAN_TAG_BYTES = 4;
  localparam int unsigned SDR_RTAG_BYTES = 6;

  // time
  localparam int unsigned SDR_SEC_W = 48;
  localparam int unsigned SDR_NS_W = 30;
  localparam int unsigned SDR_FRAC_W = 32;
  localparam int unsigned SDR_TIME_W = 64;
  localparam int unsigned SDR_TS_W = 32;
  localparam int unsigned SDR_TTC_W = 32;
  localparam int unsigned SDR_WIN_W = 18;

  // host
  localparam int unsigned SDR_AXIL_ADDR_W = 20;
  localparam int unsigned SDR_AXIL_DATA_W = 32;
  localparam int unsigned SDR_TBL_INDEX_W = 16;
  localparam int unsigned SDR_TBL_DATA_W = 128;
  localparam int unsigned SDR_CNT_W = 64;
  localparam int unsigned SDR_SLOPE_W = 24;

  // ===========================================================================
  // Build configuration
  // ===========================================================================

  typedef struct packed {
    // ports and contexts
    int unsigned num_mac_ports;
    int unsigned num_ports;
    int unsigned cpu_port;
    logic [SDR_MAX_PORTS-1:0] port_10g;
    int unsigned num_ctx;
    int unsigned num_queues;
    // buffer
    int unsigned num_cells;
    int unsigned num_qentries;
    int unsigned alloc_cache;
    int unsigned rx_fifo_beats;
    int unsigned rx_fifo_beats_1g;
    int unsigned eg_fifo_beats;
    int unsigned eg_fifo_beats_1g;
    int unsigned adm_fifo_depth;
    // forwarding
    int unsigned fdb_sets;
    int unsigned fdb_ways;
    // streams
    int unsigned sid_sets;
    int unsigned sid_ways;
    int unsigned sid_cam;
    int unsigned num_handles;
    int unsigned num_filters;
    int unsigned num_stream_gates;
    int unsigned stream_gate_len;
    int unsigned num_meters;
    int unsigned num_seqgen;
    int unsigned num_recovery;
    // gates
    int unsigned gcl_len;
    // staging FIFO depths, in entries ahead of the commit marker
    int unsigned stage_fdb;
    int unsigned stage_sid;
    int unsigned stage_psfp;
    int unsigned stage_frer;
    // descriptor spacing of the classification pipeline, in cycles
    int unsigned desc_interval;
    // descriptor queue ahead of classification, and the most descriptors
    // it may hold when a commit token goes in
    int unsigned desc_queue;
    int unsigned token_backlog;
    // config-change lead in ns
    int unsigned config_change_lead_ns;
  } sdr_cfg_t;

  localparam sdr_cfg_t SDR_CFG_ZONE = '{
      num_mac_ports: 10,
      num_ports: 11,
      cpu_port: 10,
      port_10g: 11'b111_0000_0000,
      num_ctx: 21,
      num_queues: 88,
      num_cells: SDR_NUM_CELLS,
      num_qentries: SDR_NUM_QENTRIES,
      alloc_cache: 8,
      rx_fifo_beats: 4,
      rx_fifo_beats_1g: 2,
      eg_fifo_beats: 4,
      eg_fifo_beats_1g: 2,
      adm_fifo_depth: 16,
      fdb_sets: 2048,
      fdb_ways: 4,
      sid_sets: 256,
      sid_ways: 4,
      sid_cam: 32,
      num_handles: 512,
      num_filters: 512,
      num_stream_gates: 256,
      stream_gate_len: 64,
      num_meters: 512,
      num_seqgen: 256,
      num_recovery: 256,
      gcl_len: 256,
      stage_fdb: 64,
      stage_sid: 64,
      stage_psfp: 64,
      stage_frer: 64,
      desc_interval: 4,
      desc_queue: 256,
      token_backlog: 4,
      config_change_lead_ns: 40_000
  };

  localparam sdr_cfg_t SDR_CFG_BACKBONE = '{
      num_mac_ports: 4,
      num_ports: 5,
      cpu_port: 4,
      port_10g: 11'b000_0001_1111,
      num_ctx: 9,
      num_queues: 40,
      num_cells: SDR_NUM_CELLS,
      num_qentries: SDR_NUM_QENTRIES,
      alloc_cache: 8,
      rx_fifo_beats: 4,
      rx_fifo_beats_1g: 2,
      eg_fifo_beats: 4,
      eg_fifo_beats_1g: 2,
      adm_fifo_depth: 16,
      fdb_sets: 2048,
      fdb_ways: 4,
      sid_sets: 256,
      sid_ways: 4,
      sid_cam: 32,
      num_handles: 512,
      num_filters: 512,
      num_stream_gates: 256,
      stream_gate_len: 64,
      num_meters: 512,
      num_seqgen: 256,
      num_recovery: 256,
      gcl_len: 256,
      stage_fdb: 64,
      stage_sid: 64,
      stage_psfp: 64,
      stage_frer: 64,
      desc_interval: 4,
      desc_queue: 256,
      token_backlog: 4,
      config_change_lead_ns: 10_000
  };

  // context numbering: MAC port p has express 2p and preemptable 2p+1, and
  // the CPU port, numbered last, has context 2 x cpu_port
  function automatic logic [SDR_CTX_W-1:0] sdr_ctx_of(input logic [SDR_PORT_W-1:0] port,
                                                      input logic preemptable);
    return SDR_CTX_W'({port, preemptable});
  endfunction

  function automatic logic [SDR_QUEUE_W-1:0] sdr_queue_of(input logic [SDR_PORT_W-1:0] port,
                                                          input logic [SDR_CLASS_W-1:0] cls);
    return SDR_QUEUE_W'({port, cls});
  endfunction

  // a 1 GbE MAC port, whose receive and egress queues are sized for its rate
  function automatic bit sdr_port_slow(input logic [SDR_MAX_PORTS-1:0] port_10g,
                                       input int unsigned cpu_port, input int unsigned port);
    return (port != cpu_port) && !port_10g[port];
  endfunction

  // ===========================================================================
  // Hash shared by the FDB and stream identification
  // ===========================================================================

  // CRC-16/CCITT-FALSE over a 64-bit key, most significant bit first
  function automatic logic [15:0] sdr_crc16(input logic [63:0] key);
    logic [15:0] crc;
    crc = 16'hFFFF;
    for (int i = 63; i >= 0; i--) begin
      if (crc[15] ^ key[i]) begin
        crc = {crc[14:0], 1'b0} ^ 16'h1021;
      end else begin
        crc = {crc[14:0], 1'b0};
      end
    end
    return crc;
  endfunction

  function automatic logic [10:0] sdr_fdb_hash(input logic [SDR_MAC_W-1:0] mac,
                                               input logic [SDR_VID_W-1:0] vid);
    return 11'(sdr_crc16({4'h0, vid, mac}));
  endfunction

  function automatic logic [7:0] sdr_sid_hash(input logic [SDR_MAC_W-1:0] mac,
                                              input logic [SDR_VID_W-1:0] vid, input logic source);
    return 8'(sdr_crc16({3'h0, source, vid, mac}));
  endfunction

  // ===========================================================================
  // MAC client and CPU port beats
  // ===========================================================================

  typedef struct packed {
    logic sof;
    logic err;
  } sdr_mac_user_t;

  typedef struct packed {
    logic tvalid;
    logic [SDR_MAC_DATA_W-1:0] tdata;
    logic [SDR_MAC_KEEP_W-1:0] tkeep;
    logic tlast;
    sdr_mac_user_t tuser;
  } sdr_mac_beat_t;

  // CPU to switch, metadata valid on the first beat
  typedef struct packed {
    logic sof;
    logic err;
    logic directed;
    logic [SDR_MAX_PORTS-1:0] dst_mask;
    logic [SDR_CLASS_W-1:0] cls;
    logic ts_req;
    logic [SDR_COOKIE_W-1:0] cookie;
  } sdr_cpu_rx_user_t;

  typedef struct packed {
    logic tvalid;
    logic [SDR_MAC_DATA_W-1:0] tdata;
    logic [SDR_MAC_KEEP_W-1:0] tkeep;
    logic tlast;
    sdr_cpu_rx_user_t tuser;
  } sdr_cpu_rx_beat_t;

  typedef enum logic [2:0] {
    SDR_REASON_FORWARD = 3'd0,
    SDR_REASON_FLOOD   = 3'd1,
    SDR_REASON_PTP     = 3'd2,
    SDR_REASON_STATIC  = 3'd3
  } sdr_reason_e;

  // switch to CPU, metadata valid on the first beat
  typedef struct packed {
    logic sof;
    logic err;
    logic [SDR_PORT_W-1:0] src_port;
    sdr_reason_e reason;
    logic handle_valid;
    logic [SDR_HANDLE_W-1:0] handle;
    logic [SDR_TS_W-1:0] rx_ts;
  } sdr_cpu_tx_user_t;

  typedef struct packed {
    logic tvalid;
    logic [SDR_MAC_DATA_W-1:0] tdata;
    logic [SDR_MAC_KEEP_W-1:0] tkeep;
    logic tlast;
    sdr_cpu_tx_user_t tuser;
  } sdr_cpu_tx_beat_t;

  // ===========================================================================
  // AXI4-Lite
  // ===========================================================================

  typedef struct packed {
    logic aw_valid;
    logic [SDR_AXIL_ADDR_W-1:0] aw_addr;
    logic [2:0] aw_prot;
    logic w_valid;
    logic [SDR_AXIL_DATA_W-1:0] w_data;
    logic [SDR_AXIL_DATA_W/8-1:0] w_strb;
    logic b_ready;
    logic ar_valid;
    logic [SDR_AXIL_ADDR_W-1:0] ar_addr;
    logic [2:0] ar_prot;
    logic r_ready;
  } sdr_axil_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    logic [1:0] b_resp;
    logic ar_ready;
    logic r_valid;
    logic [SDR_AXIL_DATA_W-1:0] r_data;
    logic [1:0] r_resp;
  } sdr_axil_rsp_t;

  localparam logic [1:0] SDR_RESP_OKAY = 2'b00;
  localparam logic [1:0] SDR_RESP_SLVERR = 2'b10;

  // ===========================================================================
  // Drops and count events
  // ===========================================================================

  typedef enum logic [4:0] {
    SDR_DROP_NONE         = 5'd0,
    SDR_DROP_MAC_ERR      = 5'd1,
    SDR_DROP_RUNT         = 5'd2,
    SDR_DROP_OVERSIZE     = 5'd3,
    SDR_DROP_NO_CELL      = 5'd4,
    SDR_DROP_CUT          = 5'd5,
    SDR_DROP_MAX_SDU      = 5'd6,
    SDR_DROP_BLOCKED      = 5'd7,
    SDR_DROP_GATE_CLOSED  = 5'd8,
    SDR_DROP_GATE_REALIGN = 5'd9,
    SDR_DROP_METER        = 5'd10,
    SDR_DROP_FRER_DUP     = 5'd11,
    SDR_DROP_FRER_ROGUE   = 5'd12,
    SDR_DROP_NO_DEST      = 5'd13,
    SDR_DROP_POOL         = 5'd14,
    SDR_DROP_PORT_LIMIT   = 5'd15,
    SDR_DROP_CLASS_LIMIT  = 5'd16,
    SDR_DROP_NO_QENTRY    = 5'd17,
    SDR_DROP_NO_WINDOW    = 5'd18
  } sdr_drop_e;

  localparam int unsigned SDR_NUM_DROPS = 19;

  typedef enum logic [2:0] {
    SDR_EVT_RX         = 3'd0,
    SDR_EVT_TX         = 3'd1,
    SDR_EVT_DROP       = 3'd2,
    SDR_EVT_LEARN_FAIL = 3'd3,
    SDR_EVT_FRER       = 3'd4
  } sdr_evt_e;

  // one counter event: RX and TX add a frame and its bytes, DROP counts the
  // reason against the port, FRER events use drop as a sub-code
  typedef struct packed {
    logic valid;
    sdr_evt_e kind;
    sdr_drop_e drop;
    logic [SDR_PORT_W-1:0] port;
    logic [SDR_LEN_W-1:0] bytes;
  } sdr_cnt_evt_t;

  // ===========================================================================
  // Frame descriptor and classification results
  // ===========================================================================

  typedef struct packed {
    logic token;
    logic [SDR_PORT_W-1:0] src_port;
    logic src_pre;
    logic [SDR_CELL_W-1:0] head;
    logic [SDR_CELL_W-1:0] tail;
    logic [SDR_NCELL_W-1:0] ncells;
    logic [SDR_LEN_W-1:0] len;
    logic [SDR_MAC_W-1:0] da;
    logic [SDR_MAC_W-1:0] sa;
    logic vlan_tagged;
    logic [SDR_VID_W-1:0] vid;
    logic [SDR_PCP_W-1:0] pcp;
    logic rtag;
    logic [SDR_SEQ_W-1:0] rtag_seq;
    logic [SDR_ETYPE_W-1:0] etype;
    logic ptp;
    logic cpu_directed;
    logic [SDR_MAX_PORTS-1:0] cpu_mask;
    logic [SDR_CLASS_W-1:0] cpu_class;
    logic ts_req;
    logic [SDR_COOKIE_W-1:0] cookie;
    logic [SDR_TS_W-1:0] rx_ts;
    logic [SDR_TIME_W-1:0] rx_sched;
    logic [SDR_TIME_W-1:0] rx_mono;
  } sdr_desc_t;

  // tag edits carried to egress
  typedef struct packed {
    logic vlan_tagged;
    logic rtag_present;
    logic rtag_push;
    logic rtag_pop;
    logic rtag_rewrite;
    logic [SDR_SEQ_W-1:0] seq;
  } sdr_edit_t;

  // stream branch result, zero when no stream matched
  typedef struct packed {
    logic handle_valid;
    logic [SDR_HANDLE_W-1:0] handle;
    logic ipv_valid;
    logic [SDR_CLASS_W-1:0] ipv;
    logic drop;
    sdr_drop_e drop_reason;
    logic rtag_push;
    logic rtag_pop;
    logic rtag_rewrite;
    logic [SDR_SEQ_W-1:0] seq;
    logic split_valid;
    logic [SDR_MAX_PORTS-1:0] split_mask;
  } sdr_stream_res_t;

  typedef struct packed {
    sdr_desc_t desc;
    sdr_stream_res_t stream;
  } sdr_cdesc_t;

  typedef struct packed {
    logic token;
    logic hit;
    logic is_static;
    logic [SDR_MAX_PORTS-1:0] dst_mask;
  } sdr_fdb_res_t;

  // frame metadata, stored per head cell
  typedef struct packed {
    logic [SDR_LEN_W-1:0] len;
    logic [SDR_PORT_W-1:0] src_port;
    sdr_edit_t edit;
    logic [SDR_TS_W-1:0] rx_ts;
    logic handle_valid;
    logic [SDR_HANDLE_W-1:0] handle;
    sdr_reason_e reason;
    logic ts_req;
    logic [SDR_COOKIE_W-1:0] cookie;
  } sdr_meta_t;

  // join to admission: one per classified frame, in pipeline order
  typedef struct packed {
    logic drop;
    logic [SDR_CELL_W-1:0] head;
    logic [SDR_CELL_W-1:0] tail;
    logic [SDR_NCELL_W-1:0] ncells;
    logic [SDR_CLASS_W-1:0] cls;
    logic [SDR_MAX_PORTS-1:0] dst_mask;
    sdr_meta_t meta;
  } sdr_verdict_t;

  // ===========================================================================
  // Buffer interfaces
  // ===========================================================================

  typedef struct packed {
    logic [SDR_BUF_ADDR_W-1:0] addr;
    logic [SDR_BEAT_W-1:0] data;
  } sdr_wr_beat_t;

  typedef struct packed {
    logic [SDR_CELL_W-1:0] cell_id;
    logic [SDR_CELL_W-1:0] next;
  } sdr_link_t;

  typedef struct packed {
    logic [SDR_CELL_W-1:0]  head;
    logic [SDR_CELL_W-1:0]  tail;
    logic [SDR_NCELL_W-1:0] ncells;
  } sdr_release_t;

  // one beat read for an egress context, meta valid with sof
  typedef struct packed {
    logic [SDR_CTX_W-1:0] ctx;
    logic sof;
    logic eof;
    logic [4:0] last_bytes;
    logic [SDR_BEAT_W-1:0] data;
    sdr_meta_t meta;
  } sdr_rd_beat_t;

  // queue manager to read engine: one frame copy to read for a context
  typedef struct packed {
    logic [SDR_CTX_W-1:0] ctx;
    logic [SDR_CELL_W-1:0] head;
    logic [SDR_CELL_W-1:0] tail;
    logic [SDR_NCELL_W-1:0] ncells;
    logic multi;
    logic [SDR_CLASS_W-1:0] cls;
    logic discard;
    sdr_meta_t meta;
  } sdr_rd_start_t;

  // read engine to queue manager: the copy's last beat has been read
  typedef struct packed {
    logic [SDR_CTX_W-1:0] ctx;
    logic [SDR_CELL_W-1:0] head;
    logic [SDR_CELL_W-1:0] tail;
    logic [SDR_NCELL_W-1:0] ncells;
    logic multi;
    logic [SDR_CLASS_W-1:0] cls;
  } sdr_rd_done_t;

  // head-of-queue cache entry for the scheduler
  typedef struct packed {
    logic [SDR_LEN_W-1:0] len;
    logic vlan_tagged;
    logic rtag_push;
    logic rtag_pop;
  } sdr_hoq_t;

  // a discard releases the head copy without reading a beat
  typedef struct packed {
    logic [SDR_QUEUE_W-1:0] queue;
    logic [SDR_CTX_W-1:0]   ctx;
    logic                   discard;
  } sdr_deq_t;

  // ===========================================================================
  // Gates
  // ===========================================================================

  // Time to close is a lower bound in ns, saturating at all ones. ttc_final
  // marks one that is good enough to judge any fit: the close itself, the
  // cap of a config change, or at least the search span. It is low for a
  // closed class. hold_close marks a class whose next close is the start of
  // a set-and-hold entry. window is the longest open run of each class in
  // the oper list, and hold_window the longest that ends at a set-and-hold
  // entry, in ns. All ones stands for a gate that never closes or a list not
  // yet measured. takeover and cycle_start mark the cycle in which the gates
  // first show a new oper list or the start of one of its cycles.
  typedef struct packed {
    logic [SDR_NUM_CLASSES-1:0] open;
    logic [SDR_NUM_CLASSES-1:0][SDR_TTC_W-1:0] ttc;
    logic [SDR_NUM_CLASSES-1:0] ttc_final;
    logic [SDR_NUM_CLASSES-1:0] hold_close;
    logic hold;
    logic takeover;
    logic cycle_start;
    logic [SDR_NUM_CLASSES-1:0][SDR_WIN_W-1:0] window;
    logic [SDR_NUM_CLASSES-1:0][SDR_WIN_W-1:0] hold_window;
  } sdr_gate_t;

  // ===========================================================================
  // Time base outputs
  // ===========================================================================

  typedef struct packed {
    logic [SDR_SEC_W-1:0] sec;
    logic [SDR_NS_W-1:0] ns;
    logic [SDR_TIME_W-1:0] sched;
    logic [SDR_TIME_W-1:0] mono;
    logic step;
    // schedule time and step of the next cycle, for registered compares
    logic [SDR_TIME_W-1:0] sched_next;
    logic step_next;
  } sdr_now_t;

  // host control of the time base, each request valid for one cycle; the
  // increment is in ns with a 32-bit fraction
  typedef struct packed {
    logic incr_we;
    logic [SDR_FRAC_W+7:0] incr;
    logic step;
    logic signed [SDR_SEC_W-1:0] step_sec;
    logic signed [SDR_NS_W:0] step_ns;
    logic set;
    logic [SDR_SEC_W-1:0] set_sec;
    logic [SDR_NS_W-1:0] set_ns;
  } sdr_tctl_t;

  // 1.739130 ns per cycle at 575 MHz
  localparam logic [SDR_FRAC_W+7:0] SDR_INCR_DEFAULT = {8'd1, 32'hBD37_A6F5};

  // ===========================================================================
  // Host tables, staging and commits
  // ===========================================================================

  // table select within a unit's staging lane
  localparam int unsigned SDR_TBL_SEL_W = 2;
  localparam logic [SDR_TBL_SEL_W-1:0] SDR_TBL_FILTER = 2'd0;
  localparam logic [SDR_TBL_SEL_W-1:0] SDR_TBL_METER = 2'd1;
  localparam logic [SDR_TBL_SEL_W-1:0] SDR_TBL_FRER_MAP = 2'd0;
  localparam logic [SDR_TBL_SEL_W-1:0] SDR_TBL_SEQGEN = 2'd1;
  localparam logic [SDR_TBL_SEL_W-1:0] SDR_TBL_RECOVERY = 2'd2;

  typedef struct packed {
    logic marker;
    logic [SDR_TBL_SEL_W-1:0] tbl;
    logic [SDR_TBL_INDEX_W-1:0] index;
    logic [SDR_TBL_DATA_W-1:0] data;
  } sdr_stage_t;

  typedef struct packed {
    logic [SDR_TBL_SEL_W-1:0] tbl;
    logic [SDR_TBL_INDEX_W-1:0] index;
  } sdr_tbl_rd_req_t;

  typedef struct packed {logic [SDR_TBL_DATA_W-1:0] data;} sdr_tbl_rd_rsp_t;

  // FDB entry as stored and as seen by the host (data bits 74:0)
  typedef struct packed {
    logic valid;
    logic is_static;
    logic [1:0] age;
    logic [SDR_VID_W-1:0] vid;
    logic [SDR_MAC_W-1:0] mac;
    logic [SDR_MAX_PORTS-1:0] mask;
  } sdr_fdb_entry_t;

  // stream identification entry as stored; the host sees it with the
  // valid bit at data bit 63 and the handle at bits 72:64
  typedef struct packed {
    logic valid;
    logic [SDR_HANDLE_W-1:0] handle;
    logic source;
    logic [SDR_VID_W-1:0] vid;
    logic [SDR_MAC_W-1:0] mac;
  } sdr_sid_entry_t;

  // ===========================================================================
  // Unit register regions
  // ===========================================================================

  // sdr_regs forwards accesses to the port gate and stream gate regions to
  // their owners, one at a time, and waits for the response
  typedef enum logic [1:0] {
    SDR_UREG_OK         = 2'd0,
    SDR_UREG_LATCHED    = 2'd1,
    SDR_UREG_BAD_VALUE  = 2'd2,
    SDR_UREG_UNMAPPED   = 2'd3
  } sdr_ureg_err_e;

  typedef struct packed {
    logic write;
    logic [SDR_AXIL_ADDR_W-1:0] addr;
    logic [SDR_AXIL_DATA_W-1:0] wdata;
  } sdr_ureg_req_t;

  // latch = 1 stores rlatch in the host-side read latch (a later read of the
  // high word returns it). bad_write marks a write to an RO register of the
  // region, which the host sees as BAD_WRITE, and comes with err = OK.
  typedef struct packed {
    sdr_ureg_err_e err;
    logic [SDR_AXIL_DATA_W-1:0] rdata;
    logic latch;
    logic [SDR_AXIL_DATA_W-1:0] rlatch;
    logic bad_write;
  } sdr_ureg_rsp_t;

  // commit steps seen by the owners of admin banks, each a one-cycle pulse
  typedef struct packed {
    logic latch;
    logic done;
    logic [SDR_TIME_W-1:0] done_time;
  } sdr_commit_evt_t;

  // admin bank owner status to sdr_regs
  typedef struct packed {
    logic bad_bank;
    logic realign;
    logic gate_change;
    // a latched bank waits for a change time reference slot
    logic ref_wait;
  } sdr_bank_stat_t;

  // ===========================================================================
  // Stream statistics and timestamps
  // ===========================================================================

  // stream filter counter ids
  localparam int unsigned SDR_SF_MATCHING = 0;
  localparam int unsigned SDR_SF_PASSING = 1;
  localparam int unsigned SDR_SF_SDU_DROPS = 2;
  localparam int unsigned SDR_SF_GATE_DROPS = 3;
  localparam int unsigned SDR_SF_METER_DROPS = 4;
  localparam int unsigned SDR_SF_YELLOW = 5;

  // recovery function counter ids
  localparam int unsigned SDR_RF_PASSED = 0;
  localparam int unsigned SDR_RF_DISCARDED = 1;
  localparam int unsigned SDR_RF_ROGUE = 2;
  localparam int unsigned SDR_RF_LOST = 3;
  localparam int unsigned SDR_RF_OUT_OF_ORDER = 4;
  localparam int unsigned SDR_RF_TAGLESS = 5;
  localparam int unsigned SDR_RF_RESETS = 6;
  localparam int unsigned SDR_RF_LATENT_ERRORS = 7;

  // One event updates the counters of one filter or recovery function: each
  // set bit of incr adds one to that id, and LOST adds lost instead.
  typedef struct packed {
    logic valid;
    logic [SDR_HANDLE_W-1:0] index;
    logic [7:0] incr;
    logic [5:0] lost;
  } sdr_stat_evt_t;

  // egress timestamp of one copy, already corrected by TX_LATENCY
  typedef struct packed {
    logic valid;
    logic [SDR_COOKIE_W-1:0] cookie;
    logic [31:0] sec;
    logic [SDR_NS_W-1:0] ns;
  } sdr_ts_evt_t;

  // ===========================================================================
  // Runtime configuration from the register file
  // ===========================================================================

  typedef struct packed {
    logic [SDR_VID_W-1:0] pvid;
    logic [SDR_PCP_W-1:0] def_pcp;
    logic learn_en;
    logic vlan_strip;
    logic [15:0] rx_latency_ns;
    logic [15:0] tx_latency_ns;
    logic [SDR_CELL_CNT_W-1:0] ingress_limit;
    logic [SDR_CELL_CNT_W-1:0] egress_limit;
    logic [SDR_NUM_CLASSES-1:0][SDR_CELL_CNT_W-1:0] class_limit;
    logic [SDR_NUM_CLASSES-1:0] preempt_map;
    logic [15:0] ps_per_byte;
    logic [SDR_NUM_CLASSES-1:0] cbs_en;
    logic [SDR_NUM_CLASSES-1:0][SDR_SLOPE_W-1:0] idle_slope;
  } sdr_port_cfg_t;

  typedef struct packed {
    logic [SDR_LEN_W-1:0] max_frame_len;
    logic [SDR_ETYPE_W-1:0] rtag_etype;
    logic [31:0] aging_period;
    logic [SDR_CELL_CNT_W-1:0] pool_limit;
    logic [SDR_NUM_CLASSES-1:0][SDR_CLASS_W-1:0] pcp_class;
    sdr_port_cfg_t [SDR_MAX_PORTS-1:0] port;
  } sdr_rcfg_t;

endpackage
