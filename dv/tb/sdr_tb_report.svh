// =============================================================================
// sdr_tb_report.svh : test verdict and error log
// =============================================================================

class sdr_tb_report;

  string       test_name;
  int unsigned seed;
  int          errors;
  string       first_error;
  bit          closed;
  longint      cycle;
  int          shown = 20;

  function new(string test_name, int unsigned seed);
    this.test_name = test_name;
    this.seed      = seed;
    void'($value$plusargs("max_errors=%d", shown));
  endfunction

  // log an error and keep running, so that a list of mismatches can be shown
  function void error(string reason);
    if (closed) return;
    if (errors < shown) $display("ERROR cycle %0d: %s", cycle, reason);
    if (errors == 0) first_error = reason;
    errors++;
  endfunction

  // stop at once with a failed verdict
  function void fail(string reason);
    if (!closed && errors >= shown) $display("ERROR cycle %0d: %s", cycle, reason);
    error(reason);
    close();
  endfunction

  function void figure(string name, real value);
    $display("FIGURE %s %s %0.2f", name, TB_BUILD, value);
  endfunction

  function void close();
    if (closed) return;
    closed = 1'b1;
    if (errors == 0) begin
      $display("TEST PASSED %s %s seed=%0d", test_name, TB_BUILD, seed);
    end else begin
      $display("TEST FAILED %s %s seed=%0d: %s (%0d errors)", test_name, TB_BUILD, seed,
               first_error, errors);
    end
    $finish;
  endfunction

endclass
