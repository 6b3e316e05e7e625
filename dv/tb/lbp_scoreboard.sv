// ============================================================================
// lbp_scoreboard.sv : result record comparison and window latency
// ============================================================================

module lbp_scoreboard (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] cycle,
    input logic        syn_accept,
    input logic        res_accept,
    input logic [63:0] res_data,
    input logic        res_last
);

  import lbp_tb_pkg::*;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // Expected and received records wait in their own queues and are compared
  // as soon as both sides hold one, so an expect line may also follow the
  // arrival of its record.
  record_beat_t expected_beats   [$];
  int           expected_lengths [$];
  string        expected_origins [$];

  record_beat_t seen_beats       [$];
  int           seen_lengths     [$];
  int           seen_indices     [$];
  record_beat_t partial          [$];

  int           records_received = 0;
  int           records_matched = 0;
  int           records_dropped = 0;
  int           partial_dropped = 0;

  // Latency windows: index of the syndrome beat that ends each window
  bit           latency_enabled = 1'b0;
  int           latency_windows = 0;
  int           window_of_beat   [longint];
  logic  [63:0] window_end_cycle [int];
  longint       syn_beats = 0;

  // --------------------------------------------------------------------------
  // Script side
  // --------------------------------------------------------------------------
  function automatic void add_expected(input record_t beats, input string origin);
    foreach (beats[index]) expected_beats.push_back(beats[index]);
    expected_lengths.push_back(beats.size());
    expected_origins.push_back(origin);
    compare_ready();
  endfunction

  function automatic void add_window_end(input longint beat);
    if (window_of_beat.exists(beat)) begin
      fail($sformatf("latency.txt lists beat %0d twice", beat));
    end
    window_of_beat[beat] = latency_windows;
    latency_windows++;
    latency_enabled = 1'b1;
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
      record_t expected;
      record_t seen;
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
    end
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
        partial.delete();
      end else begin

        // Syndrome beats that end a latency window
        if (syn_accept) begin
          if (window_of_beat.exists(syn_beats)) begin
            window_end_cycle[window_of_beat[syn_beats]] = cycle;
          end
          syn_beats++;
        end

        // Result beats, collected into records
        if (res_accept) begin
          partial.push_back({res_last, res_data});
          if (res_last) begin
            report_latency(records_received);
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

  function automatic void report_latency(input int record);
    if (!latency_enabled || record >= latency_windows) return;
    if (window_end_cycle.exists(record)) begin
      $display("LATENCY window=%0d cycles=%0d", record, cycle - window_end_cycle[record]);
    end else begin
      $display("[%0d] scoreboard: record %0d ended before the last syndrome beat of its window",
               cycle, record);
    end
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
