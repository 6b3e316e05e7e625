// ============================================================================
// lbp_scoreboard.sv : result records, window latency and job timing
// ============================================================================

module lbp_scoreboard (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] cycle,
    input logic        syn_accept,
    input logic        syn_ready,
    input logic        syn_stall,
    input logic        res_valid,
    input logic        res_accept,
    input logic        res_stall,
    input logic [63:0] res_data,
    input logic        res_last
);

  import lbp_tb_pkg::*;

  localparam int RECORD_LAST_BIT = 35;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // Expected and received records wait in their own queues and are compared
  // as soon as both sides hold one, so an expect line may also follow the
  // arrival of its record.
  record_beat_t expected_beats   [$];
  int           expected_lengths [$];
  string        expected_origins [$];
  longint       expected_ends    [$];

  record_beat_t seen_beats       [$];
  int           seen_lengths     [$];
  int           seen_indices     [$];
  record_beat_t partial          [$];

  int           records_received = 0;
  int           records_matched = 0;
  int           records_dropped = 0;
  int           partial_dropped = 0;

  // Syndrome beats by queue index. Beats that a reset drops from the source
  // keep their indices, so the source's drop count is added after a reset.
  longint       beats_accepted = 0;
  longint       beats_skipped = 0;
  logic  [63:0] beat_cycle       [longint];

  // Per received record: acceptance of its last beat, the input stall count
  // before its first offer, and its latency once matched (WINDOW_END_NONE or
  // WINDOW_END_UNKNOWN when it has none)
  logic  [63:0] record_cycle     [int];
  longint       record_in_stall  [int];
  longint       record_latency   [int];
  bit           offer_seen = 1'b0;

  // Stall counts and the job whose records are leaving. Input stalls are
  // counted from the first cycle with s_syn_tready high after a reset.
  longint       in_stall_total = 0;
  bit           in_counting = 1'b0;
  int           open_first = -1;
  longint       open_out_stall = 0;

  // Last job ended since reset: record range, output stalls, its input
  // stalls since the previous job end or reset, and the bounds of the
  // job's own run that are printed beside them
  bit           closed_valid = 1'b0;
  int           closed_first = 0;
  int           closed_last = 0;
  int           closed_job = 0;
  longint       closed_out_stall = 0;
  longint       closed_in_stall = 0;
  longint       closed_in_lower = 0;
  longint       closed_in_start = 0;
  longint       next_in_start = 0;
  longint       last_end_in_stall = 0;

  // --------------------------------------------------------------------------
  // Script side
  // --------------------------------------------------------------------------
  function automatic void add_expected(input record_t beats, input string origin,
                                       input longint window_end);
    foreach (beats[index]) expected_beats.push_back(beats[index]);
    expected_lengths.push_back(beats.size());
    expected_origins.push_back(origin);
    expected_ends.push_back(window_end);
    compare_ready();
  endfunction

  function automatic void skip_beats(input longint dropped);
    beats_skipped = dropped;
  endfunction

  function automatic int expected_pending();
    return expected_lengths.size();
  endfunction

  // --------------------------------------------------------------------------
  // Comparison
  // --------------------------------------------------------------------------
  function automatic string beat_text(input record_beat_t beat);
    return $sformatf("%0d %016h", beat[64], beat[63:0]);
  endfunction

  function automatic void compare_ready();
    while (expected_lengths.size() != 0 && seen_lengths.size() != 0) begin
      int         expected_length = expected_lengths.pop_front();
      int         seen_length = seen_lengths.pop_front();
      int         record = seen_indices.pop_front();
      string      origin = expected_origins.pop_front();
      longint     window_end = expected_ends.pop_front();
      record_t    expected;
      record_t    seen;
      int         beats;

      repeat (expected_length) expected.push_back(expected_beats.pop_front());
      repeat (seen_length) seen.push_back(seen_beats.pop_front());

      beats = (expected_length > seen_length) ? expected_length : seen_length;
      for (int beat = 0; beat < beats; beat++) begin
        string expected_text = (beat < expected_length) ? beat_text(expected[beat]) : "none";
        string seen_text = (beat < seen_length) ? beat_text(seen[beat]) : "none";
        if (expected_text != seen_text) begin
          fail($sformatf("record %0d beat %0d: expected %s, seen %s (expected record from %s)",
                         record, beat, expected_text, seen_text, origin));
          return;
        end
      end
      records_matched++;
      set_latency(record, window_end);
    end
  endfunction

  // Cycles from the acceptance of the window's last syndrome beat to the
  // acceptance of the record's last beat
  function automatic void set_latency(input int record, input longint window_end);
    record_latency[record] = window_end;
    if (window_end < 0 || !record_cycle.exists(record)) return;
    if (!beat_cycle.exists(window_end)) begin
      fail($sformatf("record %0d ended before syndrome beat %0d, the last of its window", record,
                     window_end));
      return;
    end
    record_latency[record] = longint'(record_cycle[record] - beat_cycle[window_end]);
    $display("LATENCY window=%0d cycles=%0d", record, record_latency[record]);
  endfunction

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  initial begin : p_monitor
    forever begin
      @(posedge clk or negedge rst_n);
      if (!rst_n) begin
        if (expected_lengths.size() != 0 || partial.size() != 0) begin
          $display("[%0d] scoreboard: reset drops %0d expected records and %0d received beats",
                   cycle, expected_lengths.size(), partial.size());
        end
        records_dropped += expected_lengths.size();
        partial_dropped += partial.size();
        expected_beats.delete();
        expected_lengths.delete();
        expected_origins.delete();
        expected_ends.delete();
        partial.delete();
        offer_seen = 1'b0;
        open_first = -1;
        open_out_stall = 0;
        closed_valid = 1'b0;
        in_counting = 1'b0;
        next_in_start = in_stall_total;
        last_end_in_stall = in_stall_total;
      end else begin

        // Syndrome beats by queue index
        if (syn_accept) begin
          beat_cycle[beats_accepted + beats_skipped] = cycle;
          beats_accepted++;
        end

        // First offer of a record, counted before this cycle's stall
        if (res_valid && !offer_seen) begin
          offer_seen = 1'b1;
          record_in_stall[records_received] = in_stall_total;
          if (open_first < 0) open_first = records_received;
        end
        if (syn_ready) in_counting = 1'b1;
        if (syn_stall && in_counting) in_stall_total++;
        if (res_stall) open_out_stall++;

        // Result beats, collected into records
        if (res_accept) begin
          partial.push_back({res_last, res_data});
          if (res_last) begin
            offer_seen = 1'b0;
            record_cycle[records_received] = cycle;
            if (partial[0][RECORD_LAST_BIT]) close_job(records_received, int'(partial[0][15:0]));
            foreach (partial[index]) seen_beats.push_back(partial[index]);
            seen_lengths.push_back(partial.size());
            seen_indices.push_back(records_received);
            partial.delete();
            records_received++;
            compare_ready();
          end
        end
      end
    end
  end

  // A record with LAST ends its job
  function automatic void close_job(input int last, input int job);
    closed_valid     = 1'b1;
    closed_first     = open_first;
    closed_last      = last;
    closed_job       = job;
    closed_out_stall = open_out_stall;
    closed_in_stall  = in_stall_total - last_end_in_stall;
    closed_in_lower  = record_in_stall[last] - record_in_stall[open_first];
    closed_in_start  = next_in_start;
    next_in_start    = record_in_stall[last];
    last_end_in_stall = in_stall_total;
    open_first       = -1;
    open_out_stall   = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Job timing against the statistics registers
  // --------------------------------------------------------------------------
  // The last ended job must be the given one (job below 0: none since
  // reset). All three counts are exact. The input stalls of a job run from
  // the cycle after the previous job's last record beat was accepted (or
  // from the end of reset) up to the acceptance of its own last record
  // beat. The bounds of the job's own run from its first record offer to
  // its last are given for the log only.
  function automatic bit job_timing(input int job, output longint latency,
                                    output longint out_stall, output longint in_stall,
                                    output longint in_lower, output longint in_upper,
                                    output string problem);
    latency   = 0;
    out_stall = 0;
    in_stall  = 0;
    in_lower  = 0;
    in_upper  = 0;
    problem   = "";
    if (job < 0) begin
      if (closed_valid) problem = $sformatf("job %04h ended, but none was expected", closed_job);
      return problem == "";
    end
    if (!closed_valid) begin
      problem = $sformatf("job %04h has not ended", job);
      return 1'b0;
    end
    if (closed_job != job) begin
      problem = $sformatf("the last job ended is %04h, expected %04h", closed_job, job);
      return 1'b0;
    end
    for (int record = closed_first; record <= closed_last; record++) begin
      if (!record_latency.exists(record)) begin
        problem = $sformatf("record %0d of job %04h is not matched", record, job);
        return 1'b0;
      end
      if (record_latency[record] == WINDOW_END_UNKNOWN) begin
        problem = $sformatf("record %0d of job %04h has no window end given", record, job);
        return 1'b0;
      end
      if (record_latency[record] > latency) latency = record_latency[record];
    end
    out_stall = closed_out_stall;
    in_stall  = closed_in_stall;
    in_lower  = closed_in_lower;
    in_upper  = in_stall_total - closed_in_start;
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  function automatic void final_check();
    if (partial.size() != 0) begin
      fail($sformatf("record %0d incomplete at the end: %0d beats without TLAST, first %s",
                     records_received, partial.size(), beat_text(partial[0])));
    end else if (seen_lengths.size() != 0) begin
      fail($sformatf("unexpected record %0d: %0d beats, first %s (%0d unexpected in all)",
                     seen_indices[0], seen_lengths[0], beat_text(seen_beats[0]),
                     seen_lengths.size()));
    end else if (expected_lengths.size() != 0) begin
      fail($sformatf("missing record: %0d expected records not received, first from %s",
                     expected_lengths.size(), expected_origins[0]));
    end
    $display("scoreboard: %0d records received, %0d matched, %0d expected dropped by reset",
             records_received, records_matched, records_dropped);
  endfunction

endmodule
