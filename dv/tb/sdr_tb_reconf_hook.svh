// =============================================================================
// sdr_tb_reconf_hook.svh : outcome override for reconfigured streams
// =============================================================================

virtual class sdr_tb_reconf_hook;

  // rebuilds the allowed outcomes of a frame after the model has run
  pure virtual function void classify(sdr_tb_frame frame);

endclass
