  // Directed tests for cover points

  // Abort arbitrated in cycle B - 1 of a refused start, from APB without a claim and from
  // sm_start with one
  task test_cover_abort_refused();
    session_cfg_t bad = default_cfg();
    longint request;
    bit [31:0] value;
    bit slverr;
    bad.pattern_count = 1;
    bad.settle = 0;
    program_cfg(bad);

    for (int source = 0; source < 2; source++) begin
      bit claim = source == 1;
      note($sformatf("%s with SETTLE 0 in R, sm_abort in R + 2, so B of the refusal is Q + 2",
                     claim ? "sm_start" : "APB start"));
      write(ADDR_IRQ_STATUS, 32'h7F);
      request = vif.cycle + 4;
      if (claim) begin
        sm_start_pulse(request);
      end else begin
        fork
          apb_write(ADDR_CTRL, 32'h1, 4'hF, request, slverr);
        join_none
      end
      sm_abort_pulse(request + 2);
      wait_until(request + 12);

      // CFG_ERROR and CFG_ERR are still set at B, done and fail rise only with a claim
      read(ADDR_STATUS, value);
      if (value[ST_DONE] != claim || value[ST_FAIL] != claim) begin
        fail($sformatf("done %0d fail %0d for a refusal hit by an abort, expected %0d", value[ST_DONE],
                       value[ST_FAIL], claim));
      end
      if (!value[ST_CFG_ERR]) fail("STATUS.CFG_ERR not set for a refusal hit by an abort");
      if (!value[ST_ABORTED]) fail("STATUS.ABORTED not set by an abort of a busy block");
      read(ADDR_CFG_ERROR, value);
      if (value != sess_cfg_error || sess_cfg_error == 0) begin
        fail($sformatf("CFG_ERROR 0x%03h, the model's causes 0x%03h", value, sess_cfg_error));
      end
      read(ADDR_IRQ_STATUS, value);
      if (!value[IRQ_CFG_ERR] || value[IRQ_DONE] != claim) begin
        fail($sformatf("IRQ_STATUS 0x%02h after a refusal hit by an abort", value));
      end
    end

    note("the next start is served normally");
    run_session(default_cfg());
  endtask

  // Start arbitrated in cycle Q + 2 of an abort, the first cycle in which it is served
  task test_cover_start_after_abort();
    session_cfg_t cfg = default_cfg();
    longint request;
    longint abort_request;
    cfg.pattern_count = 2;

    note("run the session once for its golden signature");
    run_session(cfg);
    cfg.golden = final_signature;

    note("abort in mid-shift, sm_start one cycle after sm_abort");
    program_cfg(cfg);
    start_apb(request);
    wait_until(sess_b + 20);
    abort_request = vif.cycle + 3;
    sm_abort_pulse(abort_request);
    sm_start_pulse(abort_request + 1);
    wait_until(abort_request + 4);
    if (sess_r != abort_request + 1 || !sess_from_sm) fail("start arbitrated in Q + 2 not served");
    wait_session_end();
    read_results();
    require_result(1, "session started in Q + 2 of an abort");
  endtask

  // Abort arbitrated in cycle E - 1, and a start arbitrated in Q + 2 = E
  task test_cover_start_at_abort_end();
    session_cfg_t cfg = default_cfg();
    longint request;
    longint abort_request;
    cfg.pattern_count = 1;

    note("run the session once for its golden signature");
    run_session(cfg);
    cfg.golden = final_signature;

    note("sm_abort in E - 2 and sm_start in E - 1, so done never rises for the first session");
    program_cfg(cfg);
    start_apb(request);
    wait_until(sess_r + 3);
    abort_request = sess_e - 2;
    sm_abort_pulse(abort_request);
    sm_start_pulse(abort_request + 1);
    wait_until(abort_request + 4);
    if (sess_r != abort_request + 1 || !sess_from_sm) fail("start arbitrated in Q + 2 not served");
    wait_session_end();
    read_results();
    require_result(1, "session started in Q + 2 of an abort in E - 1");
  endtask

  task run_cover_test(string test, output bit found);
    found = 1;
    case (test)
      "cover_abort_refused": test_cover_abort_refused();
      "cover_start_after_abort": test_cover_start_after_abort();
      "cover_start_at_abort_end": test_cover_start_at_abort_end();
      default: found = 0;
    endcase
  endtask
