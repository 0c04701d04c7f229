// AXI4-Stream source with random TVALID
module tb_top_source
  import tb_top_pkg::*;
#(
    parameter int DATA_W  = 128,
    parameter int USER_W  = 9,
    parameter int TAG_LSB = 1
) (
    input  logic              i_clk,
    output logic              o_tvalid,
    input  logic              i_tready,
    output logic [DATA_W-1:0] o_tdata,
    output logic [USER_W-1:0] o_tuser,
    output logic              o_tlast
);

  beat_t beats[$];
  int valid_pct;
  int limit;
  int taken;
  bit presenting;
  bit force_next;
  int start_credit[int];
  int gated[int];
  int granted[int];
  int commits;
  int pause_after;
  int pause_cycles;

  // Control from the sequencer, which calls these between clock edges
  initial begin
    valid_pct = 100;
    limit = 0;
    taken = 0;
    presenting = 0;
    force_next = 0;
    commits = 0;
    pause_after = -1;
    pause_cycles = 0;
  end

  function automatic void push(beat_t beat);
    beats.push_back(beat);
    limit++;
  endfunction

  // Forget every beat, including one presented and not taken
  function automatic void clear();
    beats.delete();
    limit = 0;
    taken = 0;
    presenting = 0;
    force_next = 0;
    start_credit.delete();
    granted.delete();
    commits = 0;
    pause_after = -1;
    pause_cycles = 0;
  endfunction

  // A job's first beat waits for its commit, where the case commits that tag at all. A start
  // sent earlier could meet a queue that holds an older job and be dropped.
  function automatic void allow_start(int tag);
    start_credit[tag] = start_credit.exists(tag) ? start_credit[tag] + 1 : 1;
    granted[tag] = granted.exists(tag) ? granted[tag] + 1 : 1;
    commits++;
  endfunction

  // A commit that brings this input no job still counts for the beats' commit gates
  function automatic void count_commit();
    commits++;
  endfunction

  // Present nothing new for a number of cycles once this many beats were taken
  function automatic void pause(int after, int cycles);
    pause_after  = after;
    pause_cycles = cycles;
  endfunction

  function automatic bit paused();
    return pause_after >= 0 && taken >= pause_after && pause_cycles > 0;
  endfunction

  function automatic int next_tag();
    return int'(beats[0].user[TAG_LSB+:8]);
  endfunction

  function automatic bit gated_start();
    return beats[0].user[0] && gated.exists(next_tag());
  endfunction

  function automatic bit has_credit();
    return start_credit.exists(next_tag()) && start_credit[next_tag()] > 0;
  endfunction

  function automatic bit commit_ahead();
    return !granted.exists(next_tag()) || granted[next_tag()] < gated[next_tag()];
  endfunction

  // A start that repeats a tag after every commit of that tag, such as one behind its own job,
  // names no queued job. It goes without a credit, because no commit will bring one.
  function automatic bit may_present();
    if (beats[0].gate > commits) return 0;
    return !gated_start() || has_credit() || !commit_ahead();
  endfunction

  // Keep the presented beat, forget the rest
  function automatic void keep_presented();
    int keep;
    keep = presenting ? 1 : 0;
    while (beats.size() > keep) void'(beats.pop_back());
    limit = taken + keep;
  endfunction

  // Keep the beats up to count in all, taken ones included, and forget the rest
  function automatic void truncate(int count);
    while (beats.size() > 0 && taken + beats.size() > count) void'(beats.pop_back());
    limit = count;
  endfunction

  // Present the next beat at the coming edge, whatever the probability
  function automatic void present_now();
    force_next = 1;
  endfunction

  // A job start is on the bus and not yet taken
  function automatic bit start_presented();
    return presenting && beats.size() > 0 && beats[0].user[0];
  endfunction

  function automatic int pending();
    return beats.size();
  endfunction

  // Beats after a handshake, idle data random
  always @(posedge i_clk) begin
    if (presenting && i_tready) begin
      void'(beats.pop_front());
      taken++;
      presenting = 0;
    end
    if (paused()) pause_cycles--;
    else if (!presenting && beats.size() > 0 && taken < limit &&
        (force_next || (may_present() && $urandom_range(
            99
        ) < valid_pct))) begin
      presenting = 1;
      if (gated_start() && (has_credit() || commit_ahead())) begin
        start_credit[next_tag()] = start_credit.exists(next_tag()) ? start_credit[next_tag()] - 1 :
            -1;
      end
    end
    force_next = 0;
    o_tvalid <= presenting;
    if (presenting) begin
      o_tdata <= DATA_W'(beats[0].data);
      o_tuser <= USER_W'(beats[0].user);
      o_tlast <= beats[0].last;
    end else begin
      o_tdata <= DATA_W'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
      o_tuser <= USER_W'($urandom);
      o_tlast <= 1'($urandom);
    end
  end

endmodule
