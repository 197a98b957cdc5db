  // Directed tests for cover points

  // A second abort and a start during an abort's drain change nothing
  task test_cover_abort_drain();
    setup_t u = base_setup();
    longint r;
    longint q;
    apb_txn second;
    apb_txn late_start;
    u.shift_length = 4;
    u.patterns = 2;
    for (int round = 0; round < 2; round++) begin
      size_cores(u.shift_length, 0);
      configure(u);
      next_stream = make_stream($urandom, mask_mode, valid_mode);
      start(r);
      wait_shifts(sess.lowest_active, 2 + round);

      // Place the second abort early in the drain with a start after it, then in the
      // drain's last cycle
      q = vif.cycle + 2;
      note($sformatf("abort in cycle %0d, a second abort %0d cycles later", q,
                     (round == 0) ? 3 : latency));
      void'(post(REG_CTRL, 1, 32'h1 << CTRL_ABORT, q));
      second = post(REG_CTRL, 1, 32'h1 << CTRL_ABORT, q + ((round == 0) ? 3 : latency));
      if (round == 0) begin
        late_start = post(REG_CTRL, 1, 32'h1 << CTRL_START, second.at_cycle + 3);
        while (!late_start.complete) wait_cycles(1);
      end
      while (!second.complete) wait_cycles(1);
      wait_session();
      if (sess.q != q) error("the second abort in the drain moved the abort");
      read(REG_STATUS, last_read);
      read_all();

      // The next session runs to its end
      session();
    end
  endtask

  // Reset during an abort's drain, then an access and a word in the first cycle after it
  task test_cover_reset_drain();
    setup_t u = base_setup();
    longint r;
    longint q;
    longint cut;
    apb_txn t;
    u.shift_length = 4;
    u.patterns = 2;
    size_cores(u.shift_length, 0);
    configure(u);
    next_stream = make_stream($urandom, mask_mode, valid_mode);
    start(r);
    wait_shifts(sess.lowest_active, 3);
    q = vif.cycle + 2;
    cut = q + 2 + $urandom_range(latency - 1, 1);
    note($sformatf("abort in cycle %0d, rst_n low in cycles %0d and %0d", q, cut, cut + 1));
    void'(post(REG_CTRL, 1, 32'h1 << CTRL_ABORT, q));
    reset_pulse(cut, 2);
    force_valid_at[cut+2] = 1;
    wait_until(cut - 1);
    t = post(REG_ID, 0, 0, cut + 3);
    while (!t.complete) wait_cycles(1);
    if (t.rdata != ID_VALUE) error("ID read in the first cycle after reset failed");
    read_all();
    configure(u);
    session();
  endtask

  // A setup phase in the decision cycle of an open access is ignored
  task test_cover_setup_in_access();
    bit [15:0] targets[2] = '{REG_PACKET_BITS, REG_ID};
    for (int n = 0; n < 4; n++) begin
      apb_txn t;
      longint d = vif.cycle + 4;
      bit is_write = (n % 2 == 0);
      t = post(targets[n/2], is_write, $urandom_range(200, 20), d);

      // Drop penable in the decision cycle, after the testbench has driven it, with a
      // write of other data to another configuration register
      // wait_until returns just after the edge that ends its cycle
      wait_until(d - 1);
      @(negedge vif.clk);
      #2;
      if (vif.cycle != d || !vif.penable) fail("decision cycle of the access missed");
      vif.penable = 1'b0;
      vif.paddr = REG_SHIFT_LENGTH;
      vif.pwrite = 1'b1;
      vif.pwdata = 32'd77;
      vif.pstrb = 4'hF;
      note($sformatf("setup phase in decision cycle %0d of a %s of 0x%03h", d,
                     is_write ? "write" : "read", targets[n/2]));
      while (!t.complete) wait_cycles(1);
      read(REG_SHIFT_LENGTH, last_read);
      read(targets[n/2], last_read);
    end
    read_all();
    test_modes("mixed");
  endtask
