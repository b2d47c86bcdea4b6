// =============================================================================
// sdr_tb_host.svh : AXI4-Lite host model
// =============================================================================

class sdr_tb_host;

  localparam int HANG_CYCLES = 20_000;

  sdr_tb_vif     vif;
  sdr_tb_report  report;

  sdr_tb_axil_op queue           [$];
  sdr_tb_axil_op current;
  int            ready_delay_max;
  int            ready_delay;
  longint        cycle;
  longint        accesses;

  function new(sdr_tb_vif vif, sdr_tb_report report);
    this.vif    = vif;
    this.report = report;
  endfunction

  function void idle_pins();
    vif.axil_req.aw_valid = 1'b0;
    vif.axil_req.w_valid  = 1'b0;
    vif.axil_req.ar_valid = 1'b0;
    vif.axil_req.aw_prot  = 3'b000;
    vif.axil_req.ar_prot  = 3'b000;
    vif.axil_req.b_ready  = 1'b0;
    vif.axil_req.r_ready  = 1'b0;
  endfunction

  // An access whose address was taken before a host reset never completes,
  // so it is closed as aborted. One not yet taken is retried after the reset.
  function void host_reset();
    if (current != null && current.started && (current.addr_done || current.data_done)) begin
      current.aborted = 1'b1;
      current.done    = 1'b1;
      current         = null;
      idle_pins();
    end
  endfunction

  function void step(longint cycle);
    this.cycle = cycle;

    // transfers at the last edge
    if (current != null && current.started) begin
      if (current.write) begin
        if (vif.aw_fire) begin
          current.addr_done     = 1'b1;
          vif.axil_req.aw_valid = 1'b0;
        end
        if (vif.w_fire) begin
          current.data_done    = 1'b1;
          vif.axil_req.w_valid = 1'b0;
        end
        if ((vif.aw_fire || vif.w_fire) && current.addr_done && current.data_done) begin
          current.taken_cycle = cycle;
        end
        if (vif.b_fire) begin
          if (!(current.addr_done && current.data_done)) begin
            report.fail("write response before its address and data were taken");
          end
          current.resp = vif.axil_rsp_seen.b_resp;
          finish_op();
        end
      end else begin
        if (vif.ar_fire) begin
          current.addr_done     = 1'b1;
          vif.axil_req.ar_valid = 1'b0;
        end
        if (vif.r_fire) begin
          if (!current.addr_done) report.fail("read data before its address was taken");
          current.resp = vif.axil_rsp_seen.r_resp;
          current.data = vif.axil_rsp_seen.r_data;
          finish_op();
        end
      end
    end else if (vif.b_fire || vif.r_fire) begin
      report.fail("AXI4-Lite response with no access outstanding");
    end

    // next access
    if (current == null && queue.size() > 0) begin
      current             = queue.pop_front();
      current.started     = 1'b1;
      current.issue_cycle = cycle;
      if (current.write) begin
        vif.axil_req.aw_valid = 1'b1;
        vif.axil_req.aw_addr  = current.addr;
        vif.axil_req.w_valid  = 1'b1;
        vif.axil_req.w_data   = current.data;
        vif.axil_req.w_strb   = current.strb;
      end else begin
        vif.axil_req.ar_valid = 1'b1;
        vif.axil_req.ar_addr  = current.addr;
      end
      ready_delay = ready_delay_max > 0 ? $urandom_range(ready_delay_max, 0) : 0;
    end

    // response ready after a random delay
    if (current != null) begin
      bit take = ready_delay == 0;
      if (ready_delay > 0) ready_delay--;
      vif.axil_req.b_ready = current.write && current.addr_done && current.data_done && take;
      vif.axil_req.r_ready = !current.write && current.addr_done && take;
      if (vif.rst_host_n && cycle - current.issue_cycle > HANG_CYCLES) begin
        report.fail(
            $sformatf(
            "AXI4-Lite %s of 0x%05h got no response", current.write ? "write" : "read", current.addr
            ));
      end
    end else begin
      vif.axil_req.b_ready = 1'b0;
      vif.axil_req.r_ready = 1'b0;
    end
  endfunction

  function void finish_op();
    current.done = 1'b1;
    current      = null;
    accesses++;
    idle_pins();
  endfunction

  // ===========================================================================
  // Accesses
  // ===========================================================================

  task automatic access (sdr_tb_axil_op op);
    queue.push_back(op);
    while (!op.done) @(negedge vif.clk);
  endtask

  task automatic write(bit [19:0] addr, bit [31:0] data, output bit [1:0] resp,
                       input bit [3:0] strb = 4'hF);
    sdr_tb_axil_op op = new();
    op.write = 1'b1;
    op.addr  = addr;
    op.data  = data;
    op.strb  = strb;
    access (op);
    resp = op.aborted ? TB_RESP_ABORTED : op.resp;
  endtask

  task automatic read(bit [19:0] addr, output bit [31:0] data, output bit [1:0] resp);
    sdr_tb_axil_op op = new();
    op.write = 1'b0;
    op.addr  = addr;
    access (op);
    data = op.data;
    resp = op.aborted ? TB_RESP_ABORTED : op.resp;
  endtask

endclass
