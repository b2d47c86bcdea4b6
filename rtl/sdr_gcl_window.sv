// =============================================================================
// sdr_gcl_window.sv : longest open window of each class
// =============================================================================

module sdr_gcl_window
  import sdr_pkg::*;
  import sdr_gcl_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    // a new oper list is in force, with its parameters
    input  logic                                            start_i,
    input  logic                                            enable_i,
    input  logic       [SDR_NUM_CLASSES-1:0]                gates_i,
    input  logic       [      GCL_LEN_W-1:0]                len_i,
    input  logic       [               31:0]                cycle_i,
    // oper list entries in index order, as the admin refill reads them
    input  logic                                            entry_valid_i,
    input  logic       [      GCL_IDX_W-1:0]                entry_idx_i,
    input  gcl_entry_t                                      entry_i,
    output logic       [SDR_NUM_CLASSES-1:0][SDR_WIN_W-1:0] window_o,
    output logic       [SDR_NUM_CLASSES-1:0][SDR_WIN_W-1:0] hold_window_o
);

  localparam int unsigned NCLS = SDR_NUM_CLASSES;

  function automatic logic [SDR_WIN_W-1:0] saturate(input logic [31:0] ns);
    return (ns[31:SDR_WIN_W] != '0) ? '1 : ns[SDR_WIN_W-1:0];
  endfunction

  // ===========================================================================
  // Entry lengths
  // ===========================================================================

  // An entry ends at the start of the next one or at the cycle end. The last
  // entry and one that reaches the cycle end run to it, and later entries
  // are skipped.
  logic busy_q;
  logic [31:0] remain_q;
  logic take;
  logic last;
  logic [31:0] entry_len;

  logic a_valid_q;
  logic a_last_q;
  logic [31:0] a_len_q;
  logic [NCLS-1:0] a_gates_q;
  logic a_hold_q;

  assign take = busy_q && entry_valid_i && (GCL_LEN_W'(entry_idx_i) < len_i);
  assign last = (GCL_LEN_W'(entry_idx_i) == len_i - GCL_LEN_W'(1)) || (entry_i.interval >= remain_q);
  assign entry_len = last ? remain_q : entry_i.interval;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q    <= 1'b0;
      remain_q  <= '0;
      a_valid_q <= 1'b0;
      a_last_q  <= 1'b0;
    end else begin
      a_valid_q <= take;
      a_last_q  <= take && last;
      if (start_i) begin
        busy_q   <= enable_i && (len_i != '0);
        remain_q <= cycle_i;
      end else if (take) begin
        remain_q <= remain_q - entry_len;
        if (last) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      a_len_q   <= entry_len;
      a_gates_q <= entry_i.gates;
      a_hold_q  <= (entry_i.op == GCL_OP_HOLD);
    end
  end

  // ===========================================================================
  // Open runs
  // ===========================================================================

  // The run open at the cycle start is kept apart with the op of the entry
  // that closes it, and joins the run open at the cycle end across the wrap.
  logic [NCLS-1:0][31:0] run_q;
  logic [NCLS-1:0][31:0] head_q;
  logic [NCLS-1:0] head_hold_q;
  logic [NCLS-1:0] closed_q;
  logic [NCLS-1:0] cand_valid_q;
  logic [NCLS-1:0] cand_hold_q;
  logic [NCLS-1:0][31:0] cand_q;
  logic b_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q        <= '0;
      head_q       <= '0;
      head_hold_q  <= '0;
      closed_q     <= '0;
      cand_valid_q <= '0;
      cand_hold_q  <= '0;
      cand_q       <= '0;
      b_end_q      <= 1'b0;
    end else begin
      b_end_q      <= a_valid_q && a_last_q;
      cand_valid_q <= '0;
      if (start_i) begin
        run_q    <= '0;
        head_q   <= '0;
        closed_q <= '0;
      end else if (a_valid_q) begin
        for (int c = 0; c < NCLS; c++) begin
          if (a_gates_q[c]) begin
            run_q[c] <= run_q[c] + a_len_q;
          end else begin
            run_q[c] <= '0;
            if (!closed_q[c]) begin
              closed_q[c]    <= 1'b1;
              head_q[c]      <= run_q[c];
              head_hold_q[c] <= a_hold_q;
            end else begin
              cand_valid_q[c] <= 1'b1;
              cand_q[c]       <= run_q[c];
              cand_hold_q[c]  <= a_hold_q;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Longest runs
  // ===========================================================================

  logic [NCLS-1:0][31:0] best_q;
  logic [NCLS-1:0][31:0] best_hold_q;
  logic [NCLS-1:0][31:0] wrap_q;
  logic c_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_q      <= '0;
      best_hold_q <= '0;
      wrap_q      <= '0;
      c_end_q     <= 1'b0;
    end else begin
      c_end_q <= b_end_q && !start_i;
      if (start_i) begin
        best_q      <= '0;
        best_hold_q <= '0;
      end else begin
        for (int c = 0; c < NCLS; c++) begin
          if (cand_valid_q[c] && cand_q[c] > best_q[c]) begin
            best_q[c] <= cand_q[c];
          end
          if (cand_valid_q[c] && cand_hold_q[c] && cand_q[c] > best_hold_q[c]) begin
            best_hold_q[c] <= cand_q[c];
          end
          wrap_q[c] <= run_q[c] + head_q[c];
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // Windows read as unlimited from a takeover until the new list has been
  // measured, so that no frame is judged by a list no longer in force.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_o      <= '1;
      hold_window_o <= '1;
    end else if (start_i) begin
      for (int c = 0; c < NCLS; c++) begin
        window_o[c]      <= ((enable_i && len_i != '0) || gates_i[c]) ? '1 : '0;
        hold_window_o[c] <= ((enable_i && len_i != '0) || gates_i[c]) ? '1 : '0;
      end
    end else if (c_end_q) begin
      for (int c = 0; c < NCLS; c++) begin
        if (!closed_q[c]) begin
          window_o[c]      <= '1;
          hold_window_o[c] <= '1;
        end else begin
          window_o[c] <= saturate((wrap_q[c] > best_q[c]) ? wrap_q[c] : best_q[c]);
          hold_window_o[c] <= saturate(
              (head_hold_q[c] && wrap_q[c] > best_hold_q[c]) ? wrap_q[c] : best_hold_q[c]
          );
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_entry_in_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> entry_len <= remain_q)
  else $error("sdr_gcl_window: entry runs past the cycle end");
  a_one_pass :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !busy_q)
  else $error("sdr_gcl_window: takeover while the last list is measured");
  for (genvar c = 0; c < NCLS; c++) begin : g_class_assert
    a_hold_within :
    assert property (@(posedge clk) disable iff (!rst_n) hold_window_o[c] <= window_o[c])
    else $error("sdr_gcl_window: class %0d hold window longer than its window", c);
  end
`endif

endmodule
