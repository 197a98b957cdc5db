// Streaming-scan testbench drivers, mirror and scoreboard

// Model outputs are 32-bit ints of which only the low bits are used, and the
// stream arithmetic mixes int and longint on purpose.
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC
package rlb_ssn_tb_pkg;
  import rlb_ssn_pkg::*;
  import rlb_ssn_model_pkg::*;

  typedef struct {
    int bus_width;
    int num_hosts;
    int max_packet_bits;
    int in_width;
    int out_width;
    int in_lanes[MAX_HOSTS];
    int out_lanes[MAX_HOSTS];
    int hop[MAX_HOSTS];
  } build_t;

  // Session fields as the registers hold them, whole register values
  typedef struct {
    bit [31:0] packet_bits;
    bit [31:0] shift_length;
    bit [31:0] capture_packets;
    bit [31:0] patterns;
    bit [31:0] capture;
    bit [31:0] host_cfg[MAX_HOSTS];
    bit [31:0] host_offset[MAX_HOSTS];
  } regs_t;

  // Valid patterns of the stream
  typedef enum int {
    VALID_FULL,
    VALID_RANDOM,
    VALID_BURST,
    VALID_ALTERNATE
  } valid_e;

  // Writable bits of the configuration registers
  localparam bit [31:0] MASK_PACKET_BITS = 32'h0000_1FFF;
  localparam bit [31:0] MASK_SHIFT_LENGTH = 32'h0000_1FFF;
  localparam bit [31:0] MASK_CAPTURE_PACKETS = 32'h0000_0FFF;
  localparam bit [31:0] MASK_PATTERNS = 32'h01FF_FFFF;
  localparam bit [31:0] MASK_CAPTURE = 32'h0000_07FF;
  localparam bit [31:0] MASK_HOST_CFG = 32'h003F_3F03;
  localparam bit [31:0] MASK_HOST_OFFSET = 32'h0000_0FFF;
  localparam bit [31:0] MASK_IRQ = 32'h0000_001F;

  // One APB transfer and its outcome
  // verilator lint_off DECLFILENAME
  class apb_txn;
    bit [15:0] addr;
    bit write;
    bit [31:0] data;
    bit [3:0] strb;
    longint at_cycle = -1;
    int idle_before;
    bit complete;
    bit [31:0] rdata;
    bit slverr;
    longint decision = -1;
    bit [31:0] expect_data;
    bit expect_slverr;
    bit lost;

    // Setup of another access in the decision cycle, drawn at random or set by a test,
    // and whether the completion cycle keeps that request on the pins
    bit stray;
    bit [15:0] stray_addr;
    bit stray_write;
    bit [31:0] stray_data;
    bit [3:0] stray_strb;
    bit stray_held;
  endclass

  // One host's view of a session: its slice, the shifts it owes and what it saw
  class host_track;
    int mode;
    int offset;
    int in_bits;
    int out_bits;
    int slice_length;
    longint shift_at[longint];
    bit [31:0] shift_in[longint];
    bit capture_at[longint];
    bit scan_low[longint];
    int compare_at[longint];
    longint finish_at = -1;
    bit [31:0] sample[int];
    bit has_sample[int];
    int shifts_seen;
    longint last_load_shift = -1;
    longint first_shift_cycle = -1;
    longint first_shift_word_cycle = -1;

    // Results as the registers show them in the current cycle
    bit finished;
    bit failed;
    bit [31:0] fail_count;
    bit [31:0] first_pattern;
    bit [31:0] first_shift;
    bit [31:0] first_mask;
  endclass

  // A session as the testbench predicts it
  class session_rec;
    regs_t regs;
    int packet_bits;
    int shift_length;
    int capture_packets;
    int patterns;
    int settle;
    int pulses;
    longint r;
    longint k;
    longint b = -1;
    longint a = -1;
    longint e = -1;
    longint q = -1;
    longint cut_at = -1;
    bit refused;
    bit [31:0] cfg_error;
    bit aborted;
    longint total_packets;
    longint total_words;
    longint words_sent;
    longint first_word_cycle = -1;
    longint last_word_cycle = -1;
    bit stream[];
    bit [63:0] out_words[longint];
    host_track host[MAX_HOSTS];
    int lowest_active = -1;
    valid_e valid_mode;
    int burst_left;
    bit burst_on = 1;
  endclass
  // verilator lint_on DECLFILENAME

  class rlb_ssn_tb_env;
    virtual rlb_ssn_tb_if vif;
    build_t build;
    string name = "unnamed";
    longint watchdog_cycles = 400000;
    int errors;
    int max_errors = 20;
    bit verbose;
    int latency;
    int delay[MAX_HOSTS+1];

    // APB master
    localparam int APB_IDLE = 0;
    localparam int APB_SETUP = 1;
    localparam int APB_ACCESS = 2;
    apb_txn apb_queue[$];
    apb_txn apb_current;
    int apb_state;
    int apb_max_idle = 3;
    int stray_percent;

    // Planned resets by cycle
    bit reset_at[longint];

    // Register mirror
    regs_t staging;
    bit [31:0] irq_enable;
    bit [31:0] irq_status;
    bit [31:0] irq_clear;
    bit [31:0] irq_events;
    bit [31:0] irq_events_next;
    bit [31:0] irq_enable_seen;
    bit irq_expected;
    bit [31:0] cfg_error;
    bit [31:0] progress;
    bit st_done;
    bit st_pass;
    bit st_fail;
    bit st_aborted;
    bit st_cfg_err;
    bit st_start_ignored;

    // Requests decided in the previous and the current cycle
    bit pend_start;
    bit pend_abort;
    bit cur_start;
    bit cur_abort;
    longint cur_request = -1;
    longint pend_request = -1;

    // Sessions: the current one and the stream that the next accepted start uses
    session_rec sess;
    session_rec prev_sess;
    session_rec next_stream;
    int sessions_run;
    int starts_ignored;
    bit [31:0] chan_in_now[MAX_HOSTS];

    // Idle bus traffic: random, or quiet but for words forced at given cycles
    bit bus_quiet;
    bit force_valid_at[longint];

    // Bus words on ssn_in by cycle, checked when they leave
    bit in_valid_at[longint];
    bit [63:0] in_data_at[longint];
    longint in_word_at[longint];
    session_rec in_sess_at[longint];
    longint out_words_checked;
    longint two_run_words;
    longint out_bits_replaced;

    // Measurements
    longint measured_window[$];
    longint measured_settle[$];
    longint scan_fall[MAX_HOSTS];
    bit scan_before[MAX_HOSTS];
    longint measured_host_delay[MAX_HOSTS];

    host_track zero_track = new();

    function new(virtual rlb_ssn_tb_if bus, build_t params);
      vif = bus;
      build = params;
      for (int h = 0; h <= build.num_hosts; h++) begin
        delay[h] = 1;
        for (int g = 0; g < h; g++) delay[h] += HOST_LATENCY + build.hop[g];
      end
      latency = delay[build.num_hosts];
      for (int h = 0; h < MAX_HOSTS; h++) begin
        measured_host_delay[h] = -1;
        scan_fall[h] = -1;
      end
    endfunction

    // Record a failure and go on, so that later checks still report
    function void error(string reason);
      $display("[%0d] ERROR %s", vif.cycle, reason);
      errors++;
      if (errors > max_errors) begin
        $display("TEST FAILED %s: too many errors", name);
        $fatal(1, "test failed");
      end
    endfunction

    function void fail(string reason);
      error(reason);
      $display("TEST FAILED %s: %s", name, reason);
      $fatal(1, "test failed");
    endfunction

    function void note(string text);
      $display("[%0d] %s", vif.cycle, text);
    endfunction

    function bit [63:0] width_mask(int width);
      return (width >= 64) ? '1 : ((64'd1 << width) - 1);
    endfunction

    // Register map
    function bit host_reg(bit [15:0] addr, output int h, output int offset);
      h = int'(addr[7:4]);
      offset = int'(addr[3:0]);
      return addr >= REG_HOST_BASE && addr < REG_HOST_BASE + 16'(16 * build.num_hosts);
    endfunction

    function bit result_reg(bit [15:0] addr, output int h, output int offset);
      h = int'(addr[8:5]);
      offset = int'(addr[4:0]);
      return addr >= REG_RESULT_BASE && addr < REG_RESULT_BASE + 16'(32 * build.num_hosts);
    endfunction

    function bit is_mapped(bit [15:0] addr);
      int h;
      int offset;
      if (addr inside {REG_ID, REG_BUILD, REG_LATENCY, REG_CTRL, REG_STATUS, REG_CFG_ERROR,
                       REG_PROGRESS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_PACKET_BITS,
                       REG_SHIFT_LENGTH, REG_CAPTURE_PACKETS, REG_PATTERNS, REG_CAPTURE}) begin
        return 1;
      end
      return host_reg(addr, h, offset) || result_reg(addr, h, offset);
    endfunction

    function bit is_config(bit [15:0] addr);
      int h;
      int offset;
      if (addr inside {REG_PACKET_BITS, REG_SHIFT_LENGTH, REG_CAPTURE_PACKETS, REG_PATTERNS,
                       REG_CAPTURE}) begin
        return 1;
      end
      return host_reg(addr, h, offset) && offset < 8;
    endfunction

    function bit [31:0] strobe_mask(bit [3:0] strb);
      return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    endfunction

    function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb, bit [31:0] mask);
      bit [31:0] bytes = strobe_mask(strb) & mask;
      return (old & ~bytes) | (data & bytes);
    endfunction

    function bit [31:0] build_word();
      return 32'(build.bus_width) | (32'(build.num_hosts) << 8) |
          (32'(build.max_packet_bits) << 16);
    endfunction

    function bit [31:0] host_build_word(int h);
      return 32'(build.in_lanes[h]) | (32'(build.out_lanes[h]) << 8) | (32'(build.hop[h]) << 16);
    endfunction

    // Reset values of every register
    function void reset_registers();
      staging.packet_bits = 0;
      staging.shift_length = 0;
      staging.capture_packets = 0;
      staging.patterns = 0;
      staging.capture = 0;
      for (int h = 0; h < MAX_HOSTS; h++) begin
        staging.host_cfg[h] = 0;
        staging.host_offset[h] = 0;
        chan_in_now[h] = 0;
      end
      irq_enable = 0;
      irq_status = 0;
      irq_clear = 0;
      irq_events = 0;
      irq_events_next = 0;
      irq_enable_seen = 0;
      irq_expected = 0;
      cfg_error = 0;
      progress = 0;
      {st_done, st_pass, st_fail, st_aborted, st_cfg_err, st_start_ignored} = 0;
      {pend_start, pend_abort, cur_start, cur_abort} = 0;
      cur_request = -1;
      pend_request = -1;
    endfunction

    // Session windows
    function bit draining(longint c);
      return sess != null && sess.q >= 0 && sess.cut_at < 0 && c >= sess.q + 2 &&
          c < sess.q + 2 + latency;
    endfunction

    function bit busy(longint c);
      if (sess == null || sess.cut_at >= 0) return 0;
      if (c < sess.r + 2) return 0;
      if (sess.q >= 0) return c < sess.q + 2 + latency;
      if (sess.refused) return c < sess.k;
      return sess.e < 0 || c < sess.e;
    endfunction

    function bit active_at(longint c);
      if (sess == null || sess.cut_at >= 0 || sess.refused || sess.a < 0) return 0;
      if (sess.q >= 0 && c >= sess.q + 2) return 0;
      return c >= sess.a && (sess.e < 0 || c < sess.e);
    endfunction

    function bit [31:0] status_word(longint c);
      status_t st;
      st.busy = busy(c);
      st.done = st_done;
      st.pass = st_pass;
      st.fail = st_fail;
      st.aborted = st_aborted;
      st.cfg_err = st_cfg_err;
      st.start_ignored = st_start_ignored;
      st.active = active_at(c);
      return 32'(st);
    endfunction

    // Session whose results the registers show in cycle c
    function session_rec result_sess(longint c);
      if (sess != null && c < sess.r + 2) return prev_sess;
      return sess;
    endfunction

    // Value of a register during cycle d
    function bit [31:0] read_value(bit [15:0] addr, longint d);
      int h;
      int offset;
      if (host_reg(addr, h, offset)) begin
        case (offset)
          0: return staging.host_cfg[h];
          4: return staging.host_offset[h];
          8: return host_build_word(h);
          default: return 0;
        endcase
      end
      if (result_reg(addr, h, offset)) begin
        host_track t;
        session_rec s = result_sess(d);
        if (s == null || s.host[h] == null) return 0;
        t = s.host[h];
        case (offset)
          0: return {30'd0, t.failed, t.finished};
          4: return t.fail_count;
          8: return t.first_pattern;
          12: return t.first_shift;
          16: return t.first_mask;
          default: return 0;
        endcase
      end
      case (addr)
        REG_ID: return ID_VALUE;
        REG_BUILD: return build_word();
        REG_LATENCY: return 32'(latency);
        REG_STATUS: return status_word(d);
        REG_CFG_ERROR: return cfg_error;
        REG_PROGRESS: return progress;
        REG_IRQ_STATUS: return irq_status;
        REG_IRQ_ENABLE: return irq_enable;
        REG_PACKET_BITS: return staging.packet_bits;
        REG_SHIFT_LENGTH: return staging.shift_length;
        REG_CAPTURE_PACKETS: return staging.capture_packets;
        REG_PATTERNS: return staging.patterns;
        REG_CAPTURE: return staging.capture;
        default: return 0;
      endcase
    endfunction

    // Predict an access in its decision cycle d, and apply a write at the end of it
    function void decide(apb_txn t, longint d);
      bit [15:0] addr = {t.addr[15:2], 2'b00};
      int h;
      int offset;
      t.decision = d;
      t.expect_slverr = !is_mapped(addr) || (t.write && is_config(addr) && busy(d));
      t.expect_data = 0;
      if (!t.write && !t.expect_slverr) t.expect_data = read_value(addr, d);
      if (!t.write || t.expect_slverr) return;
      if (reset_at.exists(d) || reset_at.exists(d + 1)) begin
        t.lost = 1;
        return;
      end
      if (host_reg(addr, h, offset)) begin
        if (offset == 0) staging.host_cfg[h] = merge(staging.host_cfg[h], t.data, t.strb, MASK_HOST_CFG);
        if (offset == 4) begin
          staging.host_offset[h] = merge(staging.host_offset[h], t.data, t.strb, MASK_HOST_OFFSET);
        end
        return;
      end
      case (addr)
        REG_CTRL: begin
          if (t.strb[0] && t.data[CTRL_START]) cur_start = 1;
          if (t.strb[0] && t.data[CTRL_ABORT]) cur_abort = 1;
          if (cur_start || cur_abort) cur_request = d;
        end
        REG_IRQ_STATUS: irq_clear = merge(0, t.data, t.strb, MASK_IRQ);
        REG_IRQ_ENABLE: irq_enable = merge(irq_enable, t.data, t.strb, MASK_IRQ);
        REG_PACKET_BITS: staging.packet_bits = merge(staging.packet_bits, t.data, t.strb, MASK_PACKET_BITS);
        REG_SHIFT_LENGTH: begin
          staging.shift_length = merge(staging.shift_length, t.data, t.strb, MASK_SHIFT_LENGTH);
        end
        REG_CAPTURE_PACKETS: begin
          staging.capture_packets = merge(staging.capture_packets, t.data, t.strb,
                                          MASK_CAPTURE_PACKETS);
        end
        REG_PATTERNS: staging.patterns = merge(staging.patterns, t.data, t.strb, MASK_PATTERNS);
        REG_CAPTURE: staging.capture = merge(staging.capture, t.data, t.strb, MASK_CAPTURE);
        default: ;
      endcase
    endfunction

    // Advance the APB master by one cycle
    function void apb_stage(longint c);
      case (apb_state)
        APB_IDLE: begin
          bit go = 0;
          if (apb_queue.size() > 0) begin
            apb_txn t = apb_queue[0];
            if (t.at_cycle >= 0) begin
              if (c == t.at_cycle - 1) go = 1;
              else if (c > t.at_cycle - 1) begin
                fail($sformatf("APB transfer for decision cycle %0d could not be placed", t.at_cycle));
              end
            end else if (t.idle_before > 0) t.idle_before--;
            else go = 1;
          end
          if (go) begin
            apb_current = apb_queue.pop_front();
            vif.psel = 1;
            vif.penable = 0;
            vif.paddr = apb_current.addr;
            vif.pwrite = apb_current.write;
            vif.pwdata = apb_current.data;
            vif.pstrb = apb_current.strb;
            vif.pprot = 3'($urandom_range(7));
            apb_state = APB_SETUP;
          end else begin
            vif.psel = 0;
            vif.penable = 0;
            vif.paddr = 16'($urandom);
            vif.pwdata = $urandom;
            vif.pwrite = 1'($urandom);
            vif.pstrb = 4'($urandom);
          end
        end
        APB_SETUP: begin
          vif.penable = 1;
          if (vif.pready !== 1'b0) begin
            error($sformatf("pready high in the first access cycle of 0x%03h", apb_current.addr));
          end
          decide(apb_current, c);

          // Now and then break the protocol with a setup of another access in the
          // decision cycle, which the slave ignores
          if (!apb_current.stray && stray_percent > 0 &&
              int'($urandom_range(99)) < stray_percent) begin
            apb_current.stray = 1;
            apb_current.stray_addr = 16'($urandom);
            apb_current.stray_write = 1'($urandom);
            apb_current.stray_data = $urandom;
            apb_current.stray_strb = 4'($urandom);
          end
          if (apb_current.stray) begin
            vif.penable = 0;
            vif.paddr = apb_current.stray_addr;
            vif.pwrite = apb_current.stray_write;
            vif.pwdata = apb_current.stray_data;
            vif.pstrb = apb_current.stray_strb;
            if (verbose) begin
              note($sformatf("stray setup of %s 0x%03h in the decision cycle of 0x%03h",
                             vif.pwrite ? "write" : "read", vif.paddr, apb_current.addr));
            end
          end
          apb_state = APB_ACCESS;
        end
        default: begin
          apb_txn t = apb_current;
          vif.penable = 1;
          if (t.stray && !t.stray_held) begin
            vif.paddr = t.addr;
            vif.pwrite = t.write;
            vif.pwdata = t.data;
            vif.pstrb = t.strb;
          end
          if (vif.pready !== 1'b1) error($sformatf("pready low in the completion cycle of 0x%03h", t.addr));
          t.rdata = vif.prdata;
          t.slverr = vif.pslverr;
          if (t.slverr !== t.expect_slverr) begin
            error($sformatf("pslverr %0d, expected %0d, %s 0x%03h data 0x%08h strb %h decision %0d",
                            t.slverr, t.expect_slverr, t.write ? "write" : "read", t.addr, t.data,
                            t.strb, t.decision));
          end
          if (!t.write && !t.expect_slverr && t.rdata !== t.expect_data) begin
            error($sformatf("read 0x%03h returned 0x%08h, expected 0x%08h, decision %0d", t.addr,
                            t.rdata, t.expect_data, t.decision));
          end
          if (verbose) begin
            note($sformatf("apb %s 0x%03h data 0x%08h slverr %0d decision %0d",
                           t.write ? "write" : "read", t.addr, t.write ? t.data : t.rdata,
                           t.slverr, t.decision));
          end
          t.complete = 1;
          apb_state = APB_IDLE;
        end
      endcase
    endfunction

    // Session fields of a register set
    function void unpack(session_rec s);
      s.packet_bits = int'(s.regs.packet_bits[12:0]);
      s.shift_length = int'(s.regs.shift_length[12:0]);
      s.capture_packets = int'(s.regs.capture_packets[11:0]);
      s.patterns = int'(s.regs.patterns[24:0]);
      s.settle = int'(s.regs.capture[7:0]);
      s.pulses = int'(s.regs.capture[10:8]);
      for (int h = 0; h < MAX_HOSTS; h++) begin
        host_track t = new();
        t.mode = (h < build.num_hosts) ? int'(s.regs.host_cfg[h][1:0]) : 0;
        t.in_bits = int'(s.regs.host_cfg[h][13:8]);
        t.out_bits = int'(s.regs.host_cfg[h][21:16]);
        t.offset = int'(s.regs.host_offset[h][11:0]);
        t.slice_length = (t.mode == MODE_COMPARE) ? t.in_bits + 2 * t.out_bits :
            ((t.in_bits > t.out_bits) ? t.in_bits : t.out_bits);
        s.host[h] = t;
        if (active(s, h) && s.lowest_active < 0) s.lowest_active = h;
      end
    endfunction

    function bit active(session_rec s, int h);
      return h < build.num_hosts && (s.host[h].mode == MODE_UNLOAD || s.host[h].mode == MODE_COMPARE);
    endfunction

    // Causes of a refused start
    function bit [31:0] check_config(session_rec s);
      bit [31:0] causes = 0;
      int window = capture_window(s.settle, s.pulses);
      bit any = 0;
      for (int h = 0; h < build.num_hosts; h++) begin
        host_track t = s.host[h];
        if (t.mode == MODE_RESERVED) causes[ERR_MODE] = 1;
        if (!active(s, h)) continue;
        any = 1;
        if (t.offset + t.slice_length > s.packet_bits) causes[ERR_SLICE_END] = 1;
        if (t.in_bits == 0 || t.in_bits > build.in_lanes[h] || t.out_bits == 0 ||
            t.out_bits > build.out_lanes[h]) begin
          causes[ERR_LANES] = 1;
        end
        if (t.mode == MODE_UNLOAD) begin
          for (int g = 0; g < build.num_hosts; g++) begin
            host_track o = s.host[g];
            if (g == h || !active(s, g)) continue;
            if (t.offset < o.offset + o.slice_length && o.offset < t.offset + t.slice_length) begin
              causes[ERR_OVERLAP] = 1;
            end
          end
        end
      end
      if (!any) causes[ERR_NO_HOST] = 1;
      if (s.packet_bits < build.bus_width || s.packet_bits > build.max_packet_bits) begin
        causes[ERR_PACKET_BITS] = 1;
      end
      if (s.shift_length == 0 || s.shift_length > MAX_SHIFT_LENGTH) causes[ERR_SHIFT_LENGTH] = 1;
      if (s.patterns == 0 || s.patterns > MAX_PATTERNS) causes[ERR_PATTERNS] = 1;
      if (s.settle == 0) causes[ERR_SETTLE] = 1;
      if (s.pulses == 0 || s.pulses > MAX_PULSES) causes[ERR_PULSES] = 1;
      if (longint'(s.capture_packets + 1) * longint'(s.packet_bits) <
          longint'(window) * longint'(build.bus_width)) begin
        causes[ERR_WINDOW] = 1;
      end
      return causes;
    endfunction

    // Shift-type index of packet n, or -1 for a capture packet
    function longint shift_index(session_rec s, longint n);
      longint period = s.shift_length + s.capture_packets;
      longint body = longint'(s.patterns) * period;
      if (n < body) begin
        longint p = n / period;
        longint q = n - p * period;
        return (q < s.shift_length) ? p * s.shift_length + q : -1;
      end
      return longint'(s.patterns) * s.shift_length + (n - body);
    endfunction

    // Packet of shift-type index k
    function longint packet_of(session_rec s, longint k);
      longint period = s.shift_length + s.capture_packets;
      longint body = longint'(s.patterns) * s.shift_length;
      if (k < body) return (k / s.shift_length) * period + (k % s.shift_length);
      return longint'(s.patterns) * period + (k - body);
    endfunction

    function bit [31:0] slice_field(session_rec s, longint n, int first, int bits);
      bit [31:0] value = 0;
      longint base = n * s.packet_bits + first;
      for (int i = 0; i < bits; i++) value[i] = s.stream[base+i];
      return value;
    endfunction

    // Arbitrate the requests decided in the previous cycle
    function void arbitrate(longint c);
      bit abort_acts = pend_abort && busy(c) && !draining(c) &&
          !(sess != null && sess.q >= 0);
      if (abort_acts) begin
        sess.q = c - 1;
        note($sformatf("abort of cycle %0d acts on the session of R=%0d", sess.q, sess.r));
      end
      if (!pend_start) return;
      if (abort_acts || busy(c) || draining(c)) begin
        starts_ignored++;
        irq_events_next[IRQ_START_IGNORED] = 1;
        note($sformatf("start of cycle %0d ignored", c - 1));
        return;
      end
      accept(c - 1);
    endfunction

    // Load the shadow and predict the outcome of a start accepted with request cycle r
    function void accept(longint r);
      session_rec s = next_stream;
      if (s == null) s = new();
      next_stream = null;
      s.regs = staging;
      s.r = r;
      s.k = r + build.num_hosts + 4;
      unpack(s);
      s.cfg_error = check_config(s);
      s.refused = s.cfg_error != 0;
      if (!s.refused) begin
        s.b = s.k;
        s.a = s.k + s.settle;
        s.total_packets = longint'(s.patterns) * (s.shift_length + s.capture_packets) +
            s.shift_length + 1;
        s.total_words = (s.total_packets * s.packet_bits + build.bus_width - 1) / build.bus_width;
        if (s.stream.size() != s.total_packets * s.packet_bits) begin
          fail($sformatf("stream holds %0d bits, the session needs %0d", s.stream.size(),
                         s.total_packets * s.packet_bits));
        end
      end
      note($sformatf("configuration: PACKET_BITS %0d SHIFT_LENGTH %0d CAPTURE_PACKETS %0d PATTERNS %0d SETTLE %0d CAPTURE_PULSES %0d%s",
                     s.packet_bits, s.shift_length, s.capture_packets, s.patterns, s.settle,
                     s.pulses, host_text(s)));
      prev_sess = sess;
      sess = s;
      sessions_run++;
      note($sformatf("start of cycle %0d accepted: K=%0d, %s", r, s.k,
                     s.refused ? $sformatf("refused 0x%03h", s.cfg_error) :
                     $sformatf("A=%0d, %0d packets in %0d words", s.a, s.total_packets,
                               s.total_words)));
    endfunction

    function string host_text(session_rec s);
      string text = "";
      for (int h = 0; h < build.num_hosts; h++) begin
        host_track t = s.host[h];
        text = {text, $sformatf("; host %0d mode %0d offset %0d in %0d out %0d", h, t.mode,
                                t.offset, t.in_bits, t.out_bits)};
      end
      return text;
    endfunction

    // Register changes at the cycle boundaries of the current session
    function void session_events(longint c);
      session_rec s = sess;
      if (s == null || s.cut_at >= 0) return;
      if (c == s.r + 2) begin
        {st_done, st_pass, st_fail, st_aborted, st_cfg_err, st_start_ignored} = 0;
        cfg_error = 0;
        progress = 0;
      end
      if (s.q >= 0 && c == s.q + 2 + latency) begin
        st_aborted = 1;
        irq_events[IRQ_ABORT] = 1;
      end
      if (s.q >= 0 && s.q + 1 < s.k) return;
      if (s.refused && c == s.k) begin
        st_done = 1;
        st_fail = 1;
        st_cfg_err = 1;
        cfg_error = s.cfg_error;
        irq_events[IRQ_DONE] = 1;
        irq_events[IRQ_FAIL] = 1;
        irq_events[IRQ_CFG_ERR] = 1;
      end
      if (s.refused) return;
      if (c == s.b) begin
        for (int h = 0; h < build.num_hosts; h++) chan_in_now[h] = 0;
      end

      // Results become visible as the hosts see their slices
      for (int h = 0; h < build.num_hosts; h++) begin
        host_track t = s.host[h];
        if (!active(s, h) || (s.q >= 0 && c > s.q + 2)) continue;
        if (t.compare_at.exists(c)) compare(s, h, t.compare_at[c]);
        if (c == t.finish_at) t.finished = 1;
        if (h == s.lowest_active && c > 0 && t.capture_at.exists(c - 1) &&
            !t.capture_at.exists(c - 2) && (s.q < 0 || c - 1 < s.q + 2)) begin
          progress++;
        end
      end
      if (s.q < 0 && c == s.e) begin
        bit failed = 0;
        for (int h = 0; h < build.num_hosts; h++) begin
          if (active(s, h) && s.host[h].mode == MODE_COMPARE && s.host[h].failed) failed = 1;
        end
        st_done = 1;
        st_pass = !failed;
        st_fail = failed;
        irq_events[IRQ_DONE] = 1;
        irq_events[IRQ_FAIL] = failed;
      end
    endfunction

    // Compare sample k of a compare-mode host with the expected and mask bits after it
    function void compare(session_rec s, int h, int k);
      host_track t = s.host[h];
      longint n = packet_of(s, k + 1);
      bit [31:0] expected = slice_field(s, n, t.offset + t.in_bits, t.out_bits);
      bit [31:0] mask = slice_field(s, n, t.offset + t.in_bits + t.out_bits, t.out_bits);
      bit [31:0] failing;
      if (!t.has_sample.exists(k)) begin
        error($sformatf("host %0d compares sample %0d, which it never took", h, k));
        return;
      end
      failing = (t.sample[k] ^ expected) & mask;
      if (failing == 0) return;
      if (t.fail_count != 32'hFFFF_FFFF) t.fail_count++;
      if (!t.failed) begin
        t.failed = 1;
        t.first_pattern = 32'(k / s.shift_length - 1);
        t.first_shift = 32'(k % s.shift_length);
        t.first_mask = failing;
      end
    endfunction

    // Interrupt status of this cycle: last cycle's clears, then this cycle's events
    function void update_irq();
      irq_expected = (irq_status & irq_enable_seen) != 0;
      irq_status = (irq_status & ~irq_clear) | irq_events;
      irq_clear = 0;
    endfunction

    // Schedule what a host owes for the slices that complete in word w, seen in cycle seen
    function void plan_word(session_rec s, int h, longint w, longint seen);
      host_track t = s.host[h];
      longint first_bit = w * build.bus_width;
      longint last_bit = first_bit + build.bus_width - 1;
      longint slice_end = t.offset + t.slice_length - 1;
      longint n;
      longint k;
      longint shifts = longint'(s.patterns + 1) * s.shift_length;
      if (last_bit < slice_end) return;
      n = (last_bit - slice_end) / s.packet_bits;
      if (n >= s.total_packets || n * s.packet_bits + slice_end < first_bit) return;
      if (n + 1 < s.total_packets && (n + 1) * s.packet_bits + t.offset <= last_bit) two_run_words++;
      k = shift_index(s, n);
      if (k < 0) return;
      if (k < shifts) begin
        longint at = seen + 2;
        t.shift_at[at] = k;
        t.shift_in[at] = slice_field(s, n, t.offset, t.in_bits);
        if (t.first_shift_word_cycle < 0) t.first_shift_word_cycle = seen - delay[h];
        if (k < longint'(s.patterns) * s.shift_length && k % s.shift_length == s.shift_length - 1) begin
          for (longint x = at + 1; x <= at + 1 + s.settle + s.pulses; x++) t.scan_low[x] = 1;
          for (longint x = at + 1 + s.settle; x <= at + s.settle + s.pulses; x++) t.capture_at[x] = 1;
        end
      end
      if (t.mode == MODE_COMPARE && k >= s.shift_length + 1) t.compare_at[seen+3] = int'(k - 1);
      if (k == shifts) begin
        t.finish_at = seen + 4;
        plan_end(s);
      end
    endfunction

    // Expected core-side pins of host h in cycle c
    function void expected_pins(int h, longint c, output bit scan, output bit shift,
                                output bit capture);
      session_rec s = sess;
      host_track t;
      longint stop;
      {scan, shift, capture} = 0;
      if (s == null || s.cut_at >= 0 || s.refused || s.b < 0 || !active(s, h)) return;
      if (s.q >= 0 && c >= s.q + 2) return;
      t = s.host[h];
      stop = t.finish_at;
      scan = c >= s.b && (stop < 0 || c < stop) && !t.scan_low.exists(c);
      shift = t.shift_at.exists(c);
      capture = t.capture_at.exists(c);
    endfunction

    // Check the core side of every host and run the cores for this cycle
    int contract_errors;

    function void core_cycle(longint c);
      if (ssm_dut_errors() != contract_errors) begin
        error($sformatf("model counts %0d core pulses against the core-side contract in cycle %0d",
                        ssm_dut_errors() - contract_errors, c - 1));
        contract_errors = ssm_dut_errors();
      end
      for (int h = 0; h < build.num_hosts; h++) begin
        bit scan;
        bit shift;
        bit capture;
        bit [31:0] out_now;
        bit [31:0] lanes_in = 32'(width_mask(build.in_lanes[h]));
        out_now = 32'(ssm_dut_core(h, c, int'(vif.scan_en[h]), int'(vif.shift_en[h]),
                                   int'(vif.capture_en[h]), int'(vif.chan_in[h])));
        vif.chan_out[h] = out_now;
        expected_pins(h, c, scan, shift, capture);
        if (shift) chan_in_now[h] = sess.host[h].shift_in[c];
        if (vif.scan_en[h] !== scan || vif.shift_en[h] !== shift || vif.capture_en[h] !== capture) begin
          error($sformatf("host %0d scan_en %0d shift_en %0d capture_en %0d, expected %0d %0d %0d",
                          h, vif.scan_en[h], vif.shift_en[h], vif.capture_en[h], scan, shift,
                          capture));
        end
        if ((vif.chan_in[h] & ~lanes_in) != 0) begin
          error($sformatf("host %0d drives chan_in 0x%08h above its %0d lanes", h, vif.chan_in[h],
                          build.in_lanes[h]));
        end
        if (vif.chan_in[h] !== chan_in_now[h]) begin
          error($sformatf("host %0d chan_in 0x%08h, expected 0x%08h", h, vif.chan_in[h],
                          chan_in_now[h]));
        end

        // Measure scan_en low ahead of the first capture pulse
        if (scan_before[h] && vif.scan_en[h] === 1'b0) scan_fall[h] = c;
        if (vif.capture_en[h] === 1'b1 && scan_fall[h] >= 0) begin
          measured_settle.push_back(c - scan_fall[h]);
          scan_fall[h] = -1;
        end
        scan_before[h] = vif.scan_en[h] === 1'b1;

        // Record the sample of a shift
        if (shift) begin
          host_track t = sess.host[h];
          int k = int'(t.shift_at[c]);
          t.sample[k] = out_now & 32'(width_mask(t.out_bits));
          t.has_sample[k] = 1;
          t.shifts_seen++;
          if (t.first_shift_cycle < 0) begin
            t.first_shift_cycle = c;
            measured_host_delay[h] = c - 2 - t.first_shift_word_cycle;
          end
          if (k % sess.shift_length == 0 && t.last_load_shift >= 0) begin
            measured_window.push_back(c - t.last_load_shift);
            t.last_load_shift = -1;
          end
          if (k < sess.patterns * sess.shift_length && k % sess.shift_length == sess.shift_length - 1) begin
            t.last_load_shift = c;
          end
        end
      end
    endfunction

    // Expected ssn_out word of a word that entered in cycle c
    function bit [63:0] expected_out(longint c);
      bit [63:0] data = in_data_at[c];
      session_rec s = in_sess_at[c];
      longint w = in_word_at[c];
      if (s == null || w < 0) return data;
      for (int b = 0; b < build.bus_width; b++) begin
        longint j = w * build.bus_width + b;
        longint n;
        longint k;
        int bit_in_packet;
        if (j >= s.total_packets * s.packet_bits) break;
        n = j / s.packet_bits;
        bit_in_packet = int'(j - n * s.packet_bits);
        k = shift_index(s, n);
        if (k < 0) continue;
        for (int h = 0; h < build.num_hosts; h++) begin
          host_track t = s.host[h];
          int i = bit_in_packet - t.offset;
          if (t.mode != MODE_UNLOAD || i < 0 || i >= t.out_bits) continue;
          if (s.q >= 0 && c + delay[h] >= s.q - 1) continue;
          if (s.cut_at >= 0) continue;
          out_bits_replaced++;
          if (k <= s.shift_length) data[b] = 0;
          else if (!t.has_sample.exists(int'(k - 1))) begin
            error($sformatf("host %0d owes out bits of sample %0d, which it never took", h, k - 1));
          end else data[b] = t.sample[int'(k-1)][i];
        end
      end
      return data;
    endfunction

    // Check the word that leaves the network in cycle c
    function void check_out(longint c);
      longint c_in = c - latency;
      bit [63:0] bus_mask = width_mask(build.bus_width);
      if (!in_valid_at.exists(c_in)) return;
      if (vif.out_valid !== in_valid_at[c_in]) begin
        error($sformatf("ssn_out_valid %0d, the word of cycle %0d had valid %0d", vif.out_valid,
                        c_in, in_valid_at[c_in]));
      end else if (in_valid_at[c_in]) begin
        bit [63:0] expected = expected_out(c_in) & bus_mask;
        out_words_checked++;
        if (in_sess_at[c_in] != null && in_word_at[c_in] >= 0) begin
          in_sess_at[c_in].out_words[in_word_at[c_in]] = vif.out_data & bus_mask;
        end
        if ((vif.out_data & bus_mask) !== expected) begin
          error($sformatf("ssn_out_data 0x%0h, expected 0x%0h (word %0d of cycle %0d, in 0x%0h)",
                          vif.out_data & bus_mask, expected, in_word_at[c_in], c_in,
                          in_data_at[c_in] & bus_mask));
        end
      end
      in_valid_at.delete(c_in);
      in_data_at.delete(c_in);
      in_word_at.delete(c_in);
      in_sess_at.delete(c_in);
    endfunction

    // Valid of the next cycle in the session's pattern
    function bit next_valid(session_rec s);
      case (s.valid_mode)
        VALID_FULL: return 1;
        VALID_ALTERNATE: return s.words_sent == 0 || !in_valid_at.exists(vif.cycle - 1) ||
            !in_valid_at[vif.cycle-1];
        VALID_BURST: begin
          if (s.burst_left == 0) begin
            s.burst_on = !s.burst_on;
            s.burst_left = s.burst_on ? $urandom_range(40, 1) : $urandom_range(12, 1);
          end
          s.burst_left--;
          return s.burst_on;
        end
        default: return $urandom_range(3) != 0;
      endcase
    endfunction

    // Drive ssn_in for cycle c: stream words from A on, idle traffic otherwise
    function void drive_bus(longint c);
      session_rec s = sess;
      bit valid;
      bit [63:0] data = {$urandom, $urandom};
      longint w = -1;
      bit sending = s != null && s.cut_at < 0 && !s.refused && s.a >= 0 && c >= s.a &&
          s.words_sent < s.total_words && !(s.q >= 0 && c >= s.q + 1);
      if (sending) begin
        valid = next_valid(s);
        if (valid) begin
          w = s.words_sent;
          for (int b = 0; b < build.bus_width; b++) begin
            longint j = w * build.bus_width + b;
            if (j < s.stream.size()) data[b] = s.stream[j];
          end
          if (w == 0) s.first_word_cycle = c;
          s.words_sent++;
          if (s.words_sent == s.total_words) s.last_word_cycle = c;
          for (int h = 0; h < build.num_hosts; h++) begin
            if (active(s, h)) plan_word(s, h, w, c + delay[h]);
          end
          if (s.words_sent == s.total_words && s.e < 0) fail("a host has no trailer slice in the stream");
        end
      end else begin
        valid = bus_quiet ? 1'b0 : 1'($urandom);
        if (force_valid_at.exists(c)) valid = 1;
      end
      data &= width_mask(build.bus_width);
      vif.in_valid = valid;
      vif.in_data = data;
      if (!reset_at.exists(c) && !reset_at.exists(c + 1)) begin
        in_valid_at[c] = valid;
        in_data_at[c] = data;
        in_word_at[c] = w;
        in_sess_at[c] = (w >= 0) ? s : null;
      end
    endfunction

    // Session end once every host's trailer slice has been sent
    function void plan_end(session_rec s);
      longint last = -1;
      for (int h = 0; h < build.num_hosts; h++) begin
        if (!active(s, h)) continue;
        if (s.host[h].finish_at < 0) return;
        if (s.host[h].finish_at > last) last = s.host[h].finish_at;
      end
      s.e = last + 1;
      note($sformatf("every trailer slice sent, session ends at E=%0d", s.e));
    endfunction

    // Result ports and ssn_active
    function void check_top(longint c);
      bit active_now = active_at(c);
      if (vif.active !== active_now) error($sformatf("ssn_active %0d, expected %0d", vif.active, active_now));
      if (vif.done !== st_done || vif.pass !== st_pass || vif.fail !== st_fail) begin
        error($sformatf("done %0d pass %0d fail %0d, expected %0d %0d %0d", vif.done, vif.pass,
                        vif.fail, st_done, st_pass, st_fail));
      end
      if (vif.irq !== irq_expected) error($sformatf("irq %0d, expected %0d", vif.irq, irq_expected));
    endfunction

    // Outputs while the reset holds
    function void check_reset_outputs(longint c);
      if (vif.pready !== 0 || vif.pslverr !== 0 || vif.out_valid !== 0 || vif.active !== 0 ||
          vif.done !== 0 || vif.pass !== 0 || vif.fail !== 0 || vif.irq !== 0 || vif.prdata !== 0) begin
        error($sformatf("outputs not idle in reset: pready %0d pslverr %0d out_valid %0d active %0d done %0d irq %0d",
                        vif.pready, vif.pslverr, vif.out_valid, vif.active, vif.done, vif.irq));
      end
      for (int h = 0; h < build.num_hosts; h++) begin
        if (vif.scan_en[h] !== 0 || vif.shift_en[h] !== 0 || vif.capture_en[h] !== 0 ||
            vif.chan_in[h] !== 0) begin
          error($sformatf("host %0d pins not idle in reset", h));
        end
      end
    endfunction

    // Take everything the reset clears
    function void apply_reset(longint c);
      if (sess != null && sess.cut_at < 0) begin
        sess.cut_at = c;
        note($sformatf("rst_n cuts the session of R=%0d", sess.r));
      end
      sess = null;
      prev_sess = null;
      next_stream = null;
      if (apb_state != APB_IDLE) begin
        apb_current.complete = 1;
        apb_current.lost = 1;
        apb_state = APB_IDLE;
      end

      // Drop placed transfers whose setup cycle the reset takes, as a master held in reset would
      while (apb_queue.size() > 0 && apb_queue[0].at_cycle >= 0 && apb_queue[0].at_cycle - 1 <= c) begin
        apb_queue[0].complete = 1;
        apb_queue[0].lost = 1;
        void'(apb_queue.pop_front());
      end

      // Words in flight or on ssn_in at the reset never leave
      for (longint i = c - latency + 1; i <= c; i++) begin
        in_valid_at[i] = 0;
        in_data_at[i] = 0;
        in_word_at[i] = -1;
        in_sess_at[i] = null;
      end
      reset_registers();
    endfunction

    function void tick();
      longint c = vif.cycle;
      bit [63:0] bus_mask = width_mask(build.bus_width);
      if (c > watchdog_cycles) fail($sformatf("cycle watchdog expired at cycle %0d", c));

      // Hold the inputs idle while the outputs still show the random initial state
      if (c < 2) begin
        vif.psel = 0;
        vif.penable = 0;
        vif.in_valid = 0;
        vif.in_data = 0;
        reset_registers();
        mdl_cycle(c, 0);
        for (int h = 0; h < build.num_hosts; h++) begin
          vif.chan_out[h] = 32'(ssm_dut_core(h, c, 0, 0, 0, 0));
        end
        return;
      end

      // Reset cycles: the first shows the flops of the cycle before
      if (reset_at.exists(c)) begin
        if (reset_at.exists(c - 1)) check_reset_outputs(c);
        else check_out(c);
        vif.psel = 0;
        vif.penable = 0;
        vif.in_valid = 1'($urandom);
        vif.in_data = {$urandom, $urandom} & bus_mask;
        in_valid_at[c] = 0;
        in_data_at[c] = 0;
        in_word_at[c] = -1;
        in_sess_at[c] = null;
        mdl_cycle(c, 0);
        mdl_check_pins(c);
        for (int h = 0; h < build.num_hosts; h++) begin
          vif.chan_out[h] = 32'(ssm_dut_core(h, c, int'(vif.scan_en[h]), int'(vif.shift_en[h]),
                                             int'(vif.capture_en[h]), int'(vif.chan_in[h])));
        end
        apply_reset(c);
        return;
      end

      // Registers and pins of this cycle, the testbench's own prediction
      irq_events = irq_events_next;
      irq_events_next = 0;
      if (irq_events[IRQ_START_IGNORED]) st_start_ignored = 1;
      session_events(c);
      arbitrate(c);
      update_irq();
      check_top(c);

      // This cycle's bus word, then the model's prediction of the cycle
      drive_bus(c);
      mdl_cycle(c, 1);
      mdl_check_pins(c);
      mdl_check_mirror(c);

      // Core side and bus output
      core_cycle(c);
      check_out(c);

      // This cycle's APB phase
      irq_enable_seen = irq_enable;
      apb_stage(c);
      pend_start = cur_start;
      pend_abort = cur_abort;
      pend_request = cur_request;
      {cur_start, cur_abort} = 0;
      cur_request = -1;
    endfunction

    // Drive the reset first and let the outputs settle before the rest of the cycle
    task run();
      @(negedge vif.clk);
      forever begin
        vif.rst_n = !reset_at.exists(vif.cycle);
        #1;
        tick();
        @(negedge vif.clk);
      end
    endtask

    // Wait helpers, acting just after a rising edge
    task wait_cycles(int count);
      repeat (count) @(posedge vif.clk);
      #1;
    endtask

    task wait_until(longint target);
      while (vif.cycle < target) @(posedge vif.clk);
      #1;
    endtask

    // Queue an APB transfer and wait for it
    task apb_access(apb_txn t);
      if (t.at_cycle < 0) begin
        t.idle_before = ($urandom_range(2) == 0) ? 0 : int'($urandom_range(apb_max_idle));
      end
      apb_queue.push_back(t);
      while (!t.complete) @(posedge vif.clk);
      #1;
    endtask

    task apb_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb, longint at_cycle,
                   output bit slverr, output longint decision);
      apb_txn t = new();
      t.addr = addr;
      t.write = 1;
      t.data = data;
      t.strb = strb;
      t.at_cycle = at_cycle;
      apb_access(t);
      slverr = t.slverr;
      decision = t.decision;
    endtask

    task write(bit [15:0] addr, bit [31:0] data);
      bit slverr;
      longint decision;
      apb_write(addr, data, 4'hF, -1, slverr, decision);
    endtask

    task read(bit [15:0] addr, output bit [31:0] data);
      apb_txn t = new();
      t.addr = addr;
      t.write = 0;
      t.strb = 4'($urandom);
      apb_access(t);
      data = t.rdata;
    endtask

    // Queue an APB transfer without waiting, placed at a decision cycle
    function apb_txn post(bit [15:0] addr, bit is_write, bit [31:0] data, longint at_cycle);
      apb_txn t = new();
      t.addr = addr;
      t.write = is_write;
      t.data = data;
      t.strb = 4'hF;
      t.at_cycle = at_cycle;
      apb_queue.push_back(t);
      return t;
    endfunction

    function void reset_pulse(longint from_cycle, int cycles);
      for (int n = 0; n < cycles; n++) reset_at[from_cycle+longint'(n)] = 1;
    endfunction

    // Build the stream of a session with the staged configuration. Compare slices come
    // from the model's stream, whose expected bits are the good-machine samples of its
    // own cores. Every other bit is the testbench's own random draw.
    // With expect_host set, the expected bits come from that host's core alone, because
    // compare hosts of other core shapes on one slice would each write their own.
    function session_rec make_stream(int seed, int mask_mode, valid_e valid_mode,
                                     int expect_host = -1);
      session_rec s = new();
      longint bits;
      longint words;
      s.regs = staging;
      unpack(s);
      s.valid_mode = valid_mode;
      s.total_packets = longint'(s.patterns) * (s.shift_length + s.capture_packets) +
          s.shift_length + 1;
      bits = s.total_packets * s.packet_bits;
      s.total_words = (bits + build.bus_width - 1) / build.bus_width;
      mdl_config();
      if (check_config(s) != 0) return s;
      s.stream = new[bits];
      if (expect_host >= 0) begin
        for (int h = 0; h < build.num_hosts; h++) begin
          if (h != expect_host && s.host[h].mode == MODE_COMPARE) ssm_set_host(h, MODE_OFF, 0, 1, 1);
        end
      end
      words = ssm_stream_make(seed, mask_mode);
      mdl_config();
      mdl_check_errors();
      if (words != s.total_words || ssm_total_packets() != s.total_packets) begin
        fail($sformatf("model stream of %0d words and %0d packets, testbench %0d and %0d (model CFG_ERROR 0x%03h)",
                       words, ssm_total_packets(), s.total_words, s.total_packets, ssm_cfg_check()));
      end
      for (longint w = 0; w < words; w++) begin
        bit [63:0] word = 64'(ssm_stream_word(w));
        for (int b = 0; b < build.bus_width; b++) begin
          longint j = w * build.bus_width + b;
          int bit_in_packet;
          bit keep = 0;
          if (j >= bits) break;
          bit_in_packet = int'(j % s.packet_bits);
          for (int h = 0; h < build.num_hosts; h++) begin
            host_track t = s.host[h];
            if (t.mode == MODE_COMPARE && bit_in_packet >= t.offset &&
                bit_in_packet < t.offset + t.slice_length) begin
              keep = 1;
            end
          end
          s.stream[j] = keep ? word[b] : 1'($urandom);
        end
      end
      return s;
    endfunction

    // Invert one expected bit of sample k of a compare host
    function void flip_expected(session_rec s, int h, longint k, int lane_index);
      host_track t = s.host[h];
      longint j = packet_of(s, k + 1) * s.packet_bits + t.offset + t.in_bits + lane_index;
      s.stream[j] = !s.stream[j];
    endfunction

    // Model build, checked against the testbench's own latencies
    function void mdl_setup();
      if (ssm_build(build.bus_width, build.num_hosts, build.max_packet_bits) != 0) begin
        fail("model refused the build");
      end
      for (int h = 0; h < build.num_hosts; h++) begin
        if (ssm_host(h, build.in_lanes[h], build.out_lanes[h], build.hop[h]) != 0) begin
          fail($sformatf("model refused host %0d", h));
        end
      end
      if (ssm_network_latency() != latency) begin
        fail($sformatf("model NETWORK_LATENCY %0d, testbench %0d", ssm_network_latency(), latency));
      end
      for (int h = 0; h < build.num_hosts; h++) begin
        if (ssm_host_delay(h) != delay[h]) fail($sformatf("model D(%0d) differs", h));
      end
    endfunction

    // Hand the staged configuration to the model
    function void mdl_config();
      ssm_set_session(int'(staging.packet_bits[12:0]), int'(staging.shift_length[12:0]),
                      int'(staging.capture_packets[11:0]), int'(staging.patterns[24:0]),
                      int'(staging.capture[7:0]), int'(staging.capture[10:8]));
      for (int h = 0; h < build.num_hosts; h++) begin
        ssm_set_host(h, int'(staging.host_cfg[h][1:0]), int'(staging.host_offset[h][11:0]),
                     int'(staging.host_cfg[h][13:8]), int'(staging.host_cfg[h][21:16]));
      end
    endfunction

    function void mdl_check_errors();
      if (ssm_model_errors() != 0) fail($sformatf("model error: %s", ssm_error_text()));
    endfunction

    // Step the model through cycle c with this cycle's inputs
    function void mdl_cycle(longint c, bit rst_n);
      if (pend_request >= 0) begin
        mdl_config();
        ssm_ctrl_write(pend_request, int'(pend_start), int'(pend_abort));
      end
      if (ssm_cycle(c, int'(rst_n), longint'(vif.in_data & width_mask(build.bus_width)),
                    int'(vif.in_valid)) != 0) begin
        mdl_check_errors();
        fail($sformatf("model refused cycle %0d", c));
      end
      mdl_check_errors();
    endfunction

    // Every output pin against the model
    function void mdl_check_pins(longint c);
      int scan;
      int shift;
      int capture;
      int lanes;
      int valid;
      longint data;
      int active_now;
      int done_now;
      int pass_now;
      int fail_now;
      bit [63:0] bus_mask = width_mask(build.bus_width);
      for (int h = 0; h < build.num_hosts; h++) begin
        void'(ssm_expect_host(h, c, scan, shift, capture, lanes));
        if (vif.scan_en[h] !== 1'(scan) || vif.shift_en[h] !== 1'(shift) ||
            vif.capture_en[h] !== 1'(capture) || vif.chan_in[h] !== 32'(lanes)) begin
          error($sformatf("host %0d pins scan %0d shift %0d capture %0d chan_in 0x%08h, model %0d %0d %0d 0x%08h",
                          h, vif.scan_en[h], vif.shift_en[h], vif.capture_en[h], vif.chan_in[h],
                          scan, shift, capture, lanes));
        end
      end
      void'(ssm_expect_out(c, valid, data));
      if (vif.out_valid !== 1'(valid)) begin
        error($sformatf("ssn_out_valid %0d, model %0d", vif.out_valid, valid));
      end else if (valid != 0 && (vif.out_data & bus_mask) !== (64'(data) & bus_mask)) begin
        error($sformatf("ssn_out_data 0x%0h, model 0x%0h", vif.out_data & bus_mask,
                        64'(data) & bus_mask));
      end
      void'(ssm_expect_top(c, active_now, done_now, pass_now, fail_now));
      if (vif.active !== 1'(active_now) || vif.done !== 1'(done_now) || vif.pass !== 1'(pass_now) ||
          vif.fail !== 1'(fail_now)) begin
        error($sformatf("ssn_active %0d done %0d pass %0d fail %0d, model %0d %0d %0d %0d",
                        vif.active, vif.done, vif.pass, vif.fail, active_now, done_now, pass_now,
                        fail_now));
      end
    endfunction

    // The testbench's register mirror against the model, so that either one's slip shows
    function void mdl_check_mirror(longint c);
      bit [31:0] value;
      value = 32'(ssm_status_at(c));
      if (value != status_word(c)) begin
        error($sformatf("STATUS mirror 0x%02h, model 0x%02h", status_word(c), value));
      end
      value = 32'(ssm_cfg_error_at(c));
      if (value != cfg_error) error($sformatf("CFG_ERROR mirror 0x%03h, model 0x%03h", cfg_error, value));
      value = 32'(ssm_progress_at(c));
      if (value != progress) error($sformatf("PROGRESS mirror %0d, model %0d", progress, value));
      value = 32'(ssm_irq_events(c));
      if (value != irq_events) error($sformatf("IRQ events mirror 0x%02h, model 0x%02h", irq_events, value));
      for (int h = 0; h < build.num_hosts; h++) begin
        int finished;
        int failed;
        int count;
        int first_pattern;
        int first_shift;
        int first_mask;
        session_rec r = result_sess(c);
        host_track t = (r == null) ? zero_track : r.host[h];
        void'(ssm_expect_result(h, c, finished, failed, count, first_pattern, first_shift,
                                first_mask));
        if (1'(finished) != t.finished || 1'(failed) != t.failed || 32'(count) != t.fail_count ||
            32'(first_pattern) != t.first_pattern || 32'(first_shift) != t.first_shift ||
            32'(first_mask) != t.first_mask) begin
          error($sformatf("host %0d results mirror %0d %0d %0d %0d %0d 0x%0h, model %0d %0d %0d %0d %0d 0x%0h",
                          h, t.finished, t.failed, t.fail_count, t.first_pattern, t.first_shift,
                          t.first_mask, finished, failed, count, first_pattern, first_shift,
                          first_mask));
        end
      end
    endfunction
  endclass

  `include "rlb_ssn_tb_tests.svh"
endpackage
// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
// verilator lint_on UNUSEDSIGNAL
