    // Signature history mirror, included in the environment class

    // Forget every entry at reset, because the table is not reset
    function void hist_reset();
      foreach (hist_known[h]) hist_known[h] = 0;
      hist_count = 0;
      hist_model_count = 0;
      hist_event_cycle.delete();
      hist_event_entry.delete();
      hist_event_value.delete();
      rlb_model_hist_clear();
    endfunction

    // Clear the count and the full flag from R + 2 of a start that won arbitration
    function void hist_start();
      if (hist_event_cycle.size() > 0) begin
        fail($sformatf("snapshot for cycle %0d still pending at R + 2 of the next start",
                       hist_event_cycle[0]));
      end
      hist_count = 0;
      hist_model_count = 0;
      exp_flags[ST_HIST_FULL] = 0;
      rlb_model_hist_clear();
    endfunction

    // Queue the snapshot that the model took with the unload pulse of cycle c
    function void hist_snapshot(longint c);
      int count = rlb_model_hist_count();
      if (count == hist_model_count) return;
      hist_model_count = count;

      // Drop a snapshot of a pulse from the abort's arbitration on, because it falls after Q + 1
      if (sess_aborted) return;
      hist_event_cycle.push_back(c + longint'(unload_latency));
      hist_event_entry.push_back(count - 1);
      hist_event_value.push_back(64'(rlb_model_hist_entry(count - 1)));
      if (verbose) begin
        note($sformatf("snapshot %0d of pattern %0d due at the end of cycle %0d", count - 1,
                       rlb_model_hist_pattern(count - 1), c + longint'(unload_latency)));
      end
    endfunction

    // Apply the snapshots written at the end of an earlier cycle
    function bit [6:0] hist_write(longint c);
      bit [6:0] events = 0;
      while (hist_event_cycle.size() > 0 && hist_event_cycle[0] < c) begin
        int entry = hist_event_entry.pop_front();
        void'(hist_event_cycle.pop_front());
        hist_words[entry] = hist_event_value.pop_front();
        hist_known[entry] = 1;
        hist_count = entry + 1;
        if (entry == HIST_ENTRIES - 1) begin
          exp_flags[ST_HIST_FULL] = 1;
          events[IRQ_HIST_FULL] = 1;
        end
      end
      return events;
    endfunction

    // Keep the snapshot due in Q + 1 and drop the later ones, in the abort's arbitration cycle
    function void hist_abort(longint q);
      while (hist_event_cycle.size() > 0 && hist_event_cycle[$] > q + 1) begin
        note($sformatf("snapshot %0d due in cycle %0d falls after Q + 1 and is dropped",
                       hist_event_entry[$], hist_event_cycle[$]));
        void'(hist_event_cycle.pop_back());
        void'(hist_event_entry.pop_back());
        void'(hist_event_value.pop_back());
      end
    endfunction
