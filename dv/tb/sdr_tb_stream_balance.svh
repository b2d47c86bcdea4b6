// =============================================================================
// sdr_tb_stream_balance.svh : frame balance of the counters read back
// =============================================================================

// The counters are balanced against the frames the scoreboard settled, not
// against the counts the reference model predicts.
class sdr_tb_stream_balance;

  localparam int NP = TB_NPORTS;

  static function void check(sdr_tb_report report, sdr_tb_scoreboard sb, longint seen[NP][32]);
    longint accepted  [NP];
    longint classified[NP];
    longint copies    [NP];
    longint counted;
    for (int p = 0; p < NP; p++) begin
      accepted[p]   = 0;
      classified[p] = 0;
      copies[p]     = 0;
    end

    foreach (sb.frames[id]) begin
      sdr_tb_frame frame = sb.frames[id];
      int          chosen = -1;
      if (frame.lost || frame.ingress_drop != SDR_DROP_NONE) continue;
      foreach (frame.outcomes[i]) begin
        if (chosen < 0 && frame.outcomes[i].deliver == frame.delivered) chosen = i;
      end
      if (chosen < 0) continue;
      accepted[frame.src_port]++;
      if (frame.outcomes[chosen].drop != SDR_DROP_NONE) begin
        classified[frame.src_port]++;
        continue;
      end
      for (int p = 0; p < NP; p++) if (frame.outcomes[chosen].dest[p]) copies[p]++;
    end

    for (int p = 0; p < NP; p++) begin
      if (seen[p][TB_CNT_RX_FRAMES] != accepted[p]) begin
        report.error($sformatf(
                     "balance: port %0d counts %0d frames received, %0d were accepted",
                     p,
                     seen[p][TB_CNT_RX_FRAMES],
                     accepted[p]
                     ));
      end
      counted = 0;
      for (int d = int'(SDR_DROP_MAX_SDU); d <= int'(SDR_DROP_NO_DEST); d++) begin
        counted += seen[p][TB_CNT_DROP+d];
      end
      if (counted != classified[p]) begin
        report.error($sformatf(
                     "balance: port %0d counts %0d classification drops, %0d frames were dropped",
                     p,
                     counted,
                     classified[p]
                     ));
      end
      counted = seen[p][TB_CNT_TX_FRAMES];
      for (int d = int'(SDR_DROP_POOL); d <= int'(SDR_DROP_NO_WINDOW); d++) begin
        counted += seen[p][TB_CNT_DROP+d];
      end
      if (counted != copies[p]) begin
        report.error($sformatf(
                     "balance: port %0d counts %0d copies sent or refused, %0d copies were due",
                     p,
                     counted,
                     copies[p]
                     ));
      end
    end
  endfunction

endclass
