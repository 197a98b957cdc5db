    // Deterministic mode tester and sync monitor, included in the environment class

    localparam longint SYNC_UNKNOWN = 64'h0000_0100_0000_0000;

    // Tester plan for the next deterministic session
    bit pad_armed;
    bit pad_reuse;
    longint pad_high_until = -1;
    longint pad_low_from = -1;
    longint pad_sync_at = -1;
    longint pad_decoy_at = -1;
    int pad_care_min = 10;
    int pad_care_max = 90;

    // Encoded channel words by pattern * (W + L) + n - 1, care bits by pattern * L + pulse
    bit [31:0] pad_words[longint];
    bit [2047:0] care_mask[longint];
    bit [2047:0] care_value[longint];
    int cubes_encoded;
    int cubes_refused;
    longint care_bits_checked;

    // Session as the monitor sees it
    bit det_session;
    bit det_cubes;
    bit det_synced;
    longint det_sync = -1;
    int det_warmup;
    int det_length;
    int det_patterns;
    longint det_samples;
    bit chan0_prev;

    // Load WARMUP into the model and park the sync until the monitor sees it
    function void det_configure();
      rlb_model_set_warmup(shadow_at(ADDR_WARMUP));
      rlb_model_set_sync(SYNC_UNKNOWN);
    endfunction

    // Draw one random cube for pattern p and encode it, retrying with new cubes
    function bit det_encode_pattern(int pattern);
      int steps = det_warmup + det_length;
      int positions = build.num_chains * det_length;
      for (int attempt = 0; attempt < 8; attempt++) begin
        // Halve the care range after each refusal. At a short warm-up the first pulses see few
        // channel bits, so a dense cube there often cannot encode.
        int top = pad_care_min + ((pad_care_max - pad_care_min) >> attempt);
        int percent = int'($urandom_range(top, pad_care_min));
        int count = build.num_channels * steps * percent / 100;
        int result;
        bit [2047:0] masks[int];
        bit [2047:0] values[int];
        if (count > positions / 2) count = positions / 2;
        masks.delete();
        values.delete();
        rlb_model_cube_clear();
        for (int n = 0; n < count; n++) begin
          int chain;
          int pulse;
          bit value;
          do begin
            chain = int'($urandom_range(build.num_chains - 1));
            pulse = int'($urandom_range(det_length - 1));
          end while (masks.exists(pulse) && masks[pulse][chain]);
          value = 1'($urandom);
          if (!masks.exists(pulse)) begin
            masks[pulse] = 0;
            values[pulse] = 0;
          end
          masks[pulse][chain] = 1;
          values[pulse][chain] = value;
          void'(rlb_model_cube_add(chain, pulse, int'(value)));
        end
        result = rlb_model_encode_pattern(pattern, {$urandom, $urandom}, 8);
        if (result != ENCODE_OK) begin
          cubes_refused++;
          note($sformatf("cube of %0d care bits for pattern %0d does not encode (%0d), new cube",
                         count, pattern, result));
          continue;
        end
        cubes_encoded++;
        for (int n = 1; n <= steps; n++) begin
          int key = pattern * steps + n - 1;
          pad_words[longint'(key)] = 32'(rlb_model_get_channels(pattern, n));
        end
        foreach (masks[pulse]) begin
          int key = pattern * det_length + pulse;
          care_mask[longint'(key)] = masks[pulse];
          care_value[longint'(key)] = values[pulse];
        end
        note($sformatf("pattern %0d: cube of %0d care bits (%0d%%) encoded", pattern, count,
                       percent));
        return 1;
      end
      return 0;
    endfunction

    // Take a deterministic session at its start check and encode its cubes
    function void det_accept();
      bit [31:0] session_word = shadow_at(ADDR_SESSION_CFG);
      det_session = session_word[0];
      det_synced = 0;
      det_sync = -1;
      det_cubes = 0;
      if (!det_session) return;
      det_warmup = rlb_model_warmup();
      det_length = int'(shadow_at(ADDR_SHIFT_LENGTH) & 32'h1FFF);
      det_patterns = int'(shadow_at(ADDR_PATTERN_COUNT)) + 1;
      rlb_model_clear_channels();
      if (!pad_armed) begin
        note("deterministic session without cubes, channels carry random data");
        return;
      end
      det_cubes = 1;
      if (!pad_reuse) begin
        pad_words.delete();
        care_mask.delete();
        care_value.delete();
        for (int p = 0; p < det_patterns; p++) begin
          if (!det_encode_pattern(p)) fail($sformatf("no cube for pattern %0d encoded", p));
        end
      end
      foreach (pad_words[key]) begin
        int steps = det_warmup + det_length;
        int index = int'(key);
        rlb_model_set_channels(index / steps, index % steps + 1, int'(pad_words[key]));
      end
    endfunction

    // Drive chan_in as the tester and watch for the sync event
    function void drive_channels(longint c);
      bit [31:0] value = $urandom;
      int pattern = -1;
      int step = -1;
      bit sampled = 0;
      bit live = det_session && sess_valid && sess_checked && sess_accepted && running(c) &&
          !(sess_aborted && c > sess_q + 2);

      // Encoded words in the sample cycles, random data elsewhere
      if (live && det_synced && rlb_model_sample_slot(c - sess_b, pattern, step) != 0) begin
        int index = pattern * (det_warmup + det_length) + step - 1;
        longint key = longint'(index);
        sampled = 1;
        if (det_cubes && pad_words.exists(key)) value = pad_words[key];
      end else if (c <= pad_sync_at) begin
        if (c == pad_sync_at || c == pad_decoy_at) value[0] = 1;
        else if (c >= pad_low_from) value[0] = 0;
        else if (c <= pad_high_until) value[0] = 1;
      end
      vif.chan_in = value & 32'(width_mask(build.num_channels));

      // Sync event: the first rise of chan_in[0] after B
      if (live && !det_synced && c > sess_b && vif.chan_in[0] && !chan0_prev) begin
        det_synced = 1;
        det_sync = c;
        rlb_model_set_sync(c - sess_b);
        sess_e = sess_b + rlb_model_end_cycle();
        rlb_model_ctrl_check(0, sess_e);
        note($sformatf("sync event Y = %0d (B+%0d), F0 = %0d, E = %0d", c, c - sess_b,
                       sess_b + rlb_model_first_pulse(0), sess_e));
      end
      if (sampled) begin
        rlb_model_set_channels(pattern, step, int'(vif.chan_in));
        det_samples++;
      end
      chan0_prev = vif.chan_in[0];
    endfunction

    // Check the care bits of a deterministic shift pulse
    function void det_check_care(int phase, int pulse);
      int index = phase * det_length + pulse;
      longint key = longint'(index);
      bit [2047:0] diff;
      if (!det_session || !det_cubes || !care_mask.exists(key)) return;
      diff = (vif.chain_si ^ care_value[key]) & care_mask[key];
      if (diff != 0) begin
        int chain = 0;
        while (!diff[chain]) chain++;
        fail($sformatf("cycle %0d: care bit chain_si[%0d] of pattern %0d pulse %0d is %0d, cube %0d",
                       vif.cycle, chain, phase, pulse, vif.chain_si[chain],
                       care_value[key][chain]));
      end
      care_bits_checked += longint'($countones(care_mask[key]));
    endfunction
