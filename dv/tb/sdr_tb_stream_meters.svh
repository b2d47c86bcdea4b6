// =============================================================================
// sdr_tb_stream_meters.svh : meter states that follow the colours seen
// =============================================================================

// One possible state of a meter, with the undecided frames that led to it.
class sdr_tb_meter_branch;
  longint      tc;
  longint      te;
  longint      last;
  bit          red;
  bit          written;
  sdr_tb_frame frame [$];
  bit          passed[$];

  function sdr_tb_meter_branch copy();
    sdr_tb_meter_branch other = new();
    other.tc      = tc;
    other.te      = te;
    other.last    = last;
    other.red     = red;
    other.written = written;
    other.frame   = frame;
    other.passed  = passed;
    return other;
  endfunction

  function bit same_state(sdr_tb_meter_branch other);
    return tc == other.tc && te == other.te && last == other.last && red == other.red &&
        written == other.written;
  endfunction
endclass

// The meters of the random-commit test. A frame whose colour may go either
// way near a bucket edge, or whose meter the commit may or may not have
// reached, splits the state. Branches leave again when the frame's fate
// shows: a copy sent means it passed the meter, and a frame that stays
// unsent long after its last beat was dropped. Branches that refill to the
// same state merge.
class sdr_tb_stream_meters;

  localparam longint UNITS_PER_BYTE = 8_000_000;
  localparam int MAX_BRANCHES = 32;
  localparam longint SETTLE_CYCLES = 30_000;

  // colours
  localparam int GREEN = 0;
  localparam int YELLOW = 1;
  localparam int RED = 2;

  longint             tolerance_ns = 16;

  // meter words in operation and those the open commit writes
  bit         [127:0] word_now  [int];
  bit         [127:0] word_new  [int];
  sdr_tb_meter_branch branches  [int] [$];
  bit                 unknown   [int];

  // the branches before the last frame of each meter, for a frame that the
  // next commit request may still overtake
  sdr_tb_meter_branch previous  [int] [$];
  int unsigned        last_id   [int];

  // figures
  longint             frames_metered;
  longint             frames_split;
  longint             branches_pruned;
  longint             meters_lost;

  // ===========================================================================
  // Meter words
  // ===========================================================================

  function bit valid(bit [127:0] word);
    return word[31];
  endfunction

  function longint cbs(bit [127:0] word);
    return longint'(word[87:64]) * UNITS_PER_BYTE;
  endfunction

  function longint ebs(bit [127:0] word);
    return longint'(word[119:96]) * UNITS_PER_BYTE;
  endfunction

  function void ensure(int m);
    if (branches.exists(m)) return;
    begin
      sdr_tb_meter_branch first = new();
      word_now[m] = '0;
      unknown[m]  = 1'b0;
      branches[m].push_back(first);
    end
  endfunction

  function bit [127:0] word_of(int m, bit written);
    return written && word_new.exists(m) ? word_new[m] : word_now[m];
  endfunction

  // ===========================================================================
  // Commits
  // ===========================================================================

  // a meter write applied to one state, as 10.3 gives it
  function void apply_write(sdr_tb_meter_branch b, bit [127:0] old_word, bit [127:0] new_word,
                            longint mono);
    if (valid(new_word) && !valid(old_word)) begin
      b.tc   = cbs(new_word);
      b.te   = ebs(new_word);
      b.last = mono;
    end else begin
      if (b.tc > cbs(new_word)) b.tc = cbs(new_word);
      if (b.te > ebs(new_word)) b.te = ebs(new_word);
    end
    b.red     = 1'b0;
    b.written = 1'b1;
  endfunction

  // Until commit done a frame may meet a meter before or after its write,
  // so every state is kept both ways.
  function void commit_request(int written[$], bit [127:0] words[$], longint mono);
    word_new.delete();
    foreach (written[i]) begin
      ensure(written[i]);
      word_new[written[i]] = words[i];
    end
    foreach (word_new[m]) begin
      sdr_tb_meter_branch both[$];
      foreach (branches[m][i]) begin
        sdr_tb_meter_branch after = branches[m][i].copy();
        apply_write(after, word_now[m], word_new[m], mono);
        both.push_back(branches[m][i]);
        both.push_back(after);
      end
      branches[m] = both;
    end
  endfunction

  // A meter left unknown is known again once it is invalid or starts full.
  function void commit_done(longint mono);
    foreach (word_new[m]) begin
      sdr_tb_meter_branch done[$];
      foreach (branches[m][i]) begin
        sdr_tb_meter_branch b = branches[m][i].copy();
        if (!b.written) apply_write(b, word_now[m], word_new[m], mono);
        b.written = 1'b0;
        done.push_back(b);
      end
      if (unknown[m] && (!valid(word_new[m]) || !valid(word_now[m]))) begin
        sdr_tb_meter_branch full = new();
        apply_write(full, '0, word_new[m], mono);
        full.written = 1'b0;
        done.push_back(full);
        unknown[m] = 1'b0;
      end
      branches[m] = done;
      word_now[m] = word_new[m];
      merge(m);
    end
    word_new.delete();
  endfunction

  // ===========================================================================
  // Colour
  // ===========================================================================

  // steps 1 to 3 of 6.4
  function void refill(sdr_tb_meter_branch b, bit [127:0] word, longint t);
    longint dt = t > b.last ? t - b.last : 0;
    longint c;
    longint excess = 0;
    b.last = t > b.last ? t : b.last;
    c      = b.tc + longint'(word[23:0]) * dt;
    if (c > cbs(word)) begin
      excess = c - cbs(word);
      c      = cbs(word);
    end
    b.tc = c;
    b.te = b.te + longint'(word[55:32]) * dt + (word[24] ? excess : 0);
    if (b.te > ebs(word)) b.te = ebs(word);
  endfunction

  // step 4 of 6.4
  function int colour_of(sdr_tb_meter_branch b, longint n);
    if (b.red) return RED;
    if (n <= b.tc) return GREEN;
    if (n <= b.te) return YELLOW;
    return RED;
  endfunction

  function void charge(sdr_tb_meter_branch b, bit [127:0] word, longint n, int result);
    case (result)
      GREEN:   b.tc = b.tc > n ? b.tc - n : 0;
      YELLOW:  b.te = b.te > n ? b.te - n : 0;
      default: if (word[26]) b.red = 1'b1;
    endcase
  endfunction

  function bit passes(bit [127:0] word, int result);
    return result == GREEN || result == YELLOW && !word[25];
  endfunction

  // The colours a frame may take in one state, at both ends of the band
  // around its time, each charged at the nominal time.
  function void meet(sdr_tb_meter_branch b, bit [127:0] word, longint n, longint t,
                     ref sdr_tb_meter_branch after[$], ref bit verdicts[$]);
    longint times  [3] = '{t, t - tolerance_ns, t + tolerance_ns};
    int     results[$];
    foreach (times[i]) begin
      sdr_tb_meter_branch probe = b.copy();
      int                 result;
      bit                 known = 1'b0;
      refill(probe, word, times[i]);
      result = colour_of(probe, n);
      foreach (results[k]) known |= results[k] == result;
      if (!known) results.push_back(result);
    end
    foreach (results[i]) begin
      sdr_tb_meter_branch next = b.copy();
      refill(next, word, t);
      charge(next, word, n, results[i]);
      after.push_back(next);
      verdicts.push_back(passes(word, results[i]));
    end
  endfunction

  // ===========================================================================
  // Frames
  // ===========================================================================

  // Whether the state may be met under the old (0) or new (1) tables: a
  // meter the open commit writes is met after its write only by frames that
  // see the new tables.
  function bit consistent(int m, sdr_tb_meter_branch b, int set);
    return !word_new.exists(m) || b.written == set;
  endfunction

  // Moves the states of meter m over a frame. reach[s] tells whether the
  // frame may meet the meter under table set s, and skip[s] whether it may
  // go past it. Returns, per set, bit 0 when the meter may pass the frame
  // and bit 1 when it may drop it.
  function void update(int m, sdr_tb_frame frame, longint mono, bit reach[2], bit skip[2],
                       output bit [1:0] result[2], input bit remember = 1'b1);
    sdr_tb_meter_branch next[$];
    bit                 pass_seen = 1'b0;
    bit                 drop_seen = 1'b0;
    longint             n = longint'(frame.len()) * UNITS_PER_BYTE;
    result = '{2'b00, 2'b00};
    ensure(m);
    prune(m, frame.last_cycle);
    if (remember) begin
      previous[m]  = branches[m];
      last_id[m] = frame.id;
    end
    if (unknown[m]) begin
      result = '{2'b11, 2'b11};
      return;
    end
    frames_metered++;
    foreach (branches[m][i]) begin
      sdr_tb_meter_branch b = branches[m][i];
      bit [127:0]         word = word_of(m, b.written);
      bit                 meets = 1'b0;
      bit                 passes_by = 1'b0;
      sdr_tb_meter_branch after[$];
      bit                 pass [$];
      for (int set = 0; set < 2; set++) begin
        if (!consistent(m, b, set)) continue;
        meets |= reach[set];
        passes_by |= skip[set];
      end
      if (passes_by || !meets) next.push_back(b);
      if (!meets) continue;
      if (!valid(word)) begin
        for (int set = 0; set < 2; set++) if (reach[set] && consistent(m, b, set)) result[set][0] = 1'b1;
        if (!passes_by) next.push_back(b);
        continue;
      end
      meet(b, word, n, mono, after, pass);
      foreach (after[k]) begin
        after[k].frame.push_back(frame);
        after[k].passed.push_back(pass[k]);
        next.push_back(after[k]);
        if (pass[k]) pass_seen = 1'b1;
        else drop_seen = 1'b1;
        for (int set = 0; set < 2; set++) begin
          if (reach[set] && consistent(m, b, set)) result[set][pass[k]?0 : 1] = 1'b1;
        end
      end
    end

    // a frame with one verdict in every state adds no condition
    if (!(pass_seen && drop_seen)) begin
      foreach (next[i]) begin
        if (next[i].frame.size() > 0 && next[i].frame[$] == frame) begin
          void'(next[i].frame.pop_back());
          void'(next[i].passed.pop_back());
        end
      end
    end else begin
      frames_split++;
    end
    branches[m] = next;
    merge(m);
  endfunction

  // A frame reclassified at a commit request may meet the new tables after
  // the write, so the states from before it are moved again that way and
  // kept beside those it has. Returns the verdicts under the new tables.
  function bit [1:0] overtaken(int m, sdr_tb_frame frame, longint mono, bit reach_new,
                               bit skip_new);
    sdr_tb_meter_branch kept [$];
    sdr_tb_meter_branch start[$];
    bit                 reach [2] = '{1'b0, reach_new};
    bit                 skip  [2] = '{1'b0, skip_new};
    bit         [  1:0] result[2];
    ensure(m);
    if (unknown[m]) return 2'b11;
    kept = branches[m];
    if (last_id.exists(m) && last_id[m] == frame.id) begin
      foreach (previous[m][i]) begin
        sdr_tb_meter_branch b = previous[m][i].copy();
        if (word_new.exists(m)) apply_write(b, word_now[m], word_new[m], mono);
        start.push_back(b);
      end
    end else begin
      foreach (kept[i]) if (consistent(m, kept[i], 1)) start.push_back(kept[i].copy());
    end
    branches[m] = start;
    update(m, frame, mono, reach, skip, result, 1'b0);
    foreach (kept[i]) branches[m].push_back(kept[i]);
    merge(m);
    return result[1];
  endfunction

  // ===========================================================================
  // Branches
  // ===========================================================================

  // A frame with a copy out passed the meter. One still unsent long after
  // its last beat was dropped, when each passing outcome sends a copy.
  function void prune(int m, longint cycle);
    sdr_tb_meter_branch kept[$];
    foreach (branches[m][i]) begin
      sdr_tb_meter_branch b = branches[m][i];
      bit                 alive = 1'b1;
      for (int k = b.frame.size() - 1; k >= 0; k--) begin
        sdr_tb_frame frame = b.frame[k];
        bit          fate_known = frame.delivered != '0;
        bit          sent = frame.delivered != '0;
        if (!fate_known && cycle - frame.last_cycle > SETTLE_CYCLES && sends_if_passed(frame)) begin
          fate_known = 1'b1;
        end
        if (!fate_known) continue;
        if (b.passed[k] != sent) alive = 1'b0;
        b.frame.delete(k);
        b.passed.delete(k);
      end
      if (alive) kept.push_back(b);
      else branches_pruned++;
    end
    if (kept.size() == 0 && branches[m].size() > 0) lose(m);
    else branches[m] = kept;
  endfunction

  function bit sends_if_passed(sdr_tb_frame frame);
    foreach (frame.outcomes[i]) begin
      if (frame.outcomes[i].drop == SDR_DROP_NONE && frame.outcomes[i].deliver == '0) return 1'b0;
    end
    return !frame.lost;
  endfunction

  function void merge(int m);
    sdr_tb_meter_branch kept[$];
    foreach (branches[m][i]) begin
      bit known = 1'b0;
      foreach (kept[k]) begin
        if (kept[k].same_state(branches[m][i])) begin
          known = 1'b1;
          // the state is the same, so the conditions of either may be dropped
          kept[k].frame.delete();
          kept[k].passed.delete();
        end
      end
      if (!known) kept.push_back(branches[m][i]);
    end
    branches[m] = kept;
    if (branches[m].size() > MAX_BRANCHES) lose(m);
  endfunction

  // With too many states left, the meter gives either verdict until a
  // commit makes it valid again with full buckets.
  function void lose(int m);
    if (!unknown[m]) meters_lost++;
    unknown[m] = 1'b1;
    branches[m].delete();
  endfunction

endclass
