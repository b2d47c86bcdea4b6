// =============================================================================
// sdr_tb_axil_op.svh : one AXI4-Lite access of the host model
// =============================================================================

class sdr_tb_axil_op;

  bit                           write;
  bit     [SDR_AXIL_ADDR_W-1:0] addr;
  bit     [SDR_AXIL_DATA_W-1:0] data;
  bit     [                3:0] strb;
  bit     [                1:0] resp;
  bit                           started;
  bit                           addr_done;
  bit                           data_done;
  bit                           done;
  bit                           aborted;
  longint                       issue_cycle;
  longint                       taken_cycle;

endclass
