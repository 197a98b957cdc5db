    // Mask table mirror, included in the environment class

    localparam bit [15:0] ADDR_MASK_BASE = 16'h4000;
    localparam bit [15:0] ADDR_MASK_END = 16'h8000;
    localparam int MASK_MAX_WAITS = 8;

    // The RAM is not reset, so a bit is known only once it has been written
    bit [31:0] mask_words[64][64];
    bit [31:0] mask_known[64][64];
    int mask_waits_max_seen;
    int mask_accesses;
    int mask_busy_reads;

    // A write reaches the RAM two cycles after its decision cycle
    localparam int MASK_WRITE_DELAY = 2;
    bit mask_write_pending;
    longint mask_write_decision;
    int mask_write_entry;
    int mask_write_word;
    bit [31:0] mask_write_bytes;
    bit [31:0] mask_write_data;

    function int mask_word_count();
      return (build.num_chains + 31) / 32;
    endfunction

    function bit in_mask_window(bit [15:0] addr);
      return addr >= ADDR_MASK_BASE && addr < ADDR_MASK_END;
    endfunction

    function int mask_entry_of(bit [15:0] addr);
      return (int'(addr) - int'(ADDR_MASK_BASE)) >> 8;
    endfunction

    function int mask_word_of(bit [15:0] addr);
      return (int'(addr) >> 2) & 63;
    endfunction

    function bit is_mask(bit [15:0] addr);
      return in_mask_window(addr) && mask_entry_of(addr) < build.mask_entries &&
          mask_word_of(addr) < mask_word_count();
    endfunction

    function bit [15:0] mask_addr(int entry, int word);
      return ADDR_MASK_BASE + 16'(256 * entry + 4 * word);
    endfunction

    // Chain bits that exist in one word of an entry
    function bit [31:0] mask_valid_bits(int word);
      int spare = 32 * (word + 1) - build.num_chains;
      if (spare <= 0) return 32'hFFFF_FFFF;
      if (spare >= 32) return 0;
      return 32'hFFFF_FFFF >> spare;
    endfunction

    // Predict one mask-table access at its decision cycle
    function void decide_mask(apb_txn t, longint c);
      bit [15:0] addr = t.addr & 16'hFFFC;
      int entry = mask_entry_of(addr);
      int word = mask_word_of(addr);
      bit [31:0] bytes = strobe_mask(t.strb) & mask_valid_bits(word);
      t.decision = c;
      t.expect_slverr = 0;
      t.expect_data = 0;
      mask_accesses++;
      if (t.write) begin
        t.expect_mask = 0;
        if (lock || busy(c)) begin
          t.expect_slverr = 1;
          return;
        end
        mask_write_pending = 1;
        mask_write_decision = c;
        mask_write_entry = entry;
        mask_write_word = word;
        mask_write_bytes = bytes;
        mask_write_data = t.data;
        return;
      end
      if (busy(c)) mask_busy_reads++;
      t.expect_data = mask_words[entry][word];
      t.expect_mask = mask_known[entry][word] | ~mask_valid_bits(word);
    endfunction

    // Apply a pending write once it has reached the RAM, or drop it when a reset
    // takes effect before that
    function void settle_mask_write(longint c);
      int entry = mask_write_entry;
      int word = mask_write_word;
      if (!mask_write_pending) return;
      if (c == mask_write_decision + 1 && reset_at.exists(c)) begin
        note($sformatf("mask write decided in cycle %0d dropped by the reset", mask_write_decision));
        mask_write_pending = 0;
        return;
      end
      if (c < mask_write_decision + longint'(MASK_WRITE_DELAY)) return;
      mask_words[entry][word] = (mask_words[entry][word] & ~mask_write_bytes) |
          (mask_write_data & mask_write_bytes);
      mask_known[entry][word] |= mask_write_bytes;
      rlb_model_set_mask_word(entry, word, int'(mask_words[entry][word]));
      mask_write_pending = 0;
    endfunction

    // Count wait states of an access in the mask window, and say whether one more is allowed
    function bit mask_wait(apb_txn t, longint c);
      int waits = int'(c - t.decision) + 1;
      if (!in_mask_window(t.addr & 16'hFFFC)) return 0;
      if (waits > mask_waits_max_seen) mask_waits_max_seen = waits;
      return waits <= MASK_MAX_WAITS;
    endfunction

    function void note_mask_completion(apb_txn t, longint c);
      int waits = int'(c - t.decision);
      if (in_mask_window(t.addr & 16'hFFFC) && waits > mask_waits_max_seen) begin
        mask_waits_max_seen = waits;
      end
    endfunction
