// =============================================================================
// sdr_layout_pkg.sv : reduced build configuration for unit layouts
// =============================================================================

package sdr_layout_pkg;
  import sdr_pkg::*;

  // One 1 GbE port, one 10 GbE port and the CPU port, with small tables.
  // Hash sets, handles, sequence generators and recovery functions keep the
  // sizes that their units are written for.
  localparam sdr_cfg_t SDR_CFG_LAYOUT = '{
      num_mac_ports:         2,
      num_ports:             3,
      cpu_port:              2,
      port_10g:              11'b000_0000_0110,
      num_ctx:               5,
      num_queues:            24,
      num_cells:             1024,
      num_qentries:          1024,
      alloc_cache:           8,
      rx_fifo_beats:         4,
      rx_fifo_beats_1g:      2,
      eg_fifo_beats:         4,
      eg_fifo_beats_1g:      2,
      adm_fifo_depth:        16,
      fdb_sets:              256,
      fdb_ways:              4,
      sid_sets:              256,
      sid_ways:              4,
      sid_cam:               8,
      num_handles:           256,
      num_filters:           64,
      num_stream_gates:      32,
      stream_gate_len:       16,
      num_meters:            64,
      num_seqgen:            256,
      num_recovery:          256,
      gcl_len:               64,
      stage_fdb:             16,
      stage_sid:             16,
      stage_psfp:            16,
      stage_frer:            16,
      desc_interval:         4,
      desc_queue:            64,
      token_backlog:         4,
      config_change_lead_ns: 10_000
  };

  // One 10 GbE port and the CPU port, for units whose size goes with the
  // number of receive contexts or counter rows
  localparam sdr_cfg_t SDR_CFG_LAYOUT_ONE = '{
      num_mac_ports:         1,
      num_ports:             2,
      cpu_port:              1,
      port_10g:              11'b000_0000_0011,
      num_ctx:               3,
      num_queues:            16,
      num_cells:             1024,
      num_qentries:          1024,
      alloc_cache:           8,
      rx_fifo_beats:         4,
      rx_fifo_beats_1g:      2,
      eg_fifo_beats:         4,
      eg_fifo_beats_1g:      2,
      adm_fifo_depth:        16,
      fdb_sets:              256,
      fdb_ways:              4,
      sid_sets:              256,
      sid_ways:              4,
      sid_cam:               8,
      num_handles:           256,
      num_filters:           64,
      num_stream_gates:      32,
      stream_gate_len:       16,
      num_meters:            64,
      num_seqgen:            256,
      num_recovery:          256,
      gcl_len:               64,
      stage_fdb:             16,
      stage_sid:             16,
      stage_psfp:            16,
      stage_frer:            16,
      desc_interval:         4,
      desc_queue:            64,
      token_backlog:         4,
      config_change_lead_ns: 10_000
  };

endpackage
