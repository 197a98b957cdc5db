// Testbench models and scoreboards

// Model outputs are 32-bit ints and register offsets index small tables,
// so only their low bits are used.
// verilator lint_off UNUSEDSIGNAL
package rlb_tb_pkg;
  import rlb_model_pkg::*;

  typedef struct {
    int num_chains;
    int max_chain_length;
    int longest_chain;
    int num_channels;
    int prpg_width;
    int decomp_width;
    int misr_width;
    int num_domains;
    int num_groups;
    int seed_entries;
    int mask_entries;
  } build_t;

  // Register offsets
  localparam bit [15:0] ADDR_ID = 16'h000;
  localparam bit [15:0] ADDR_BUILD0 = 16'h004;
  localparam bit [15:0] ADDR_BUILD1 = 16'h008;
  localparam bit [15:0] ADDR_BUILD2 = 16'h00C;
  localparam bit [15:0] ADDR_BUILD3 = 16'h010;
  localparam bit [15:0] ADDR_CTRL = 16'h020;
  localparam bit [15:0] ADDR_STATUS = 16'h024;
  localparam bit [15:0] ADDR_CFG_ERROR = 16'h028;
  localparam bit [15:0] ADDR_IRQ_STATUS = 16'h030;
  localparam bit [15:0] ADDR_IRQ_ENABLE = 16'h034;
  localparam bit [15:0] ADDR_SESSION_CFG = 16'h040;
  localparam bit [15:0] ADDR_CAPTURE_CFG = 16'h044;
  localparam bit [15:0] ADDR_SHIFT_LENGTH = 16'h048;
  localparam bit [15:0] ADDR_PATTERN_COUNT = 16'h04C;
  localparam bit [15:0] ADDR_RESEED_INTERVAL = 16'h050;
  localparam bit [15:0] ADDR_SEED_COUNT = 16'h054;
  localparam bit [15:0] ADDR_MASK_INTERVAL = 16'h058;
  localparam bit [15:0] ADDR_MASK_COUNT = 16'h05C;
  localparam bit [15:0] ADDR_WARMUP = 16'h060;
  localparam bit [15:0] ADDR_HISTORY_CFG = 16'h064;
  localparam bit [15:0] ADDR_WEIGHT0 = 16'h070;
  localparam bit [15:0] ADDR_WEIGHT1 = 16'h074;
  localparam bit [15:0] ADDR_LOW_TOGGLE = 16'h078;
  localparam bit [15:0] ADDR_GOLDEN_LO = 16'h080;
  localparam bit [15:0] ADDR_GOLDEN_HI = 16'h084;
  localparam bit [15:0] ADDR_SIG_LO = 16'h088;
  localparam bit [15:0] ADDR_SIG_HI = 16'h08C;
  localparam bit [15:0] ADDR_HIST_COUNT = 16'h090;
  localparam bit [15:0] ADDR_SEED_BASE = 16'h100;
  localparam bit [15:0] ADDR_HIST_BASE = 16'h1000;
  localparam int HIST_ENTRIES = 64;

  // STATUS bits
  localparam int ST_BUSY = 0;
  localparam int ST_DONE = 1;
  localparam int ST_PASS = 2;
  localparam int ST_FAIL = 3;
  localparam int ST_ABORTED = 4;
  localparam int ST_CFG_ERR = 5;
  localparam int ST_SM_SESSION = 6;
  localparam int ST_SIG_MATCH = 7;
  localparam int ST_SM_MISSED = 8;
  localparam int ST_ZERO_GUARD = 9;
  localparam int ST_HIST_FULL = 10;

  // IRQ_STATUS bits
  localparam int IRQ_DONE = 0;
  localparam int IRQ_FAIL = 1;
  localparam int IRQ_ABORT = 2;
  localparam int IRQ_CFG_ERR = 3;
  localparam int IRQ_START_IGNORED = 4;
  localparam int IRQ_ZERO_GUARD = 5;
  localparam int IRQ_HIST_FULL = 6;

  typedef struct {
    int mode;
    int prpg_poly;
    int misr_poly;
    int reseed_en;
    int mask_en;
    int shift_div;
    int settle;
    int domain_en;
    int pulses;
    int stagger;
    int gap;
    int shift_length;
    int pattern_count;
    int reseed_interval;
    int seed_count;
    bit [31:0] weight0;
    bit [31:0] weight1;
    bit [31:0] low_toggle;
    bit [63:0] golden;
  } session_cfg_t;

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
    bit [31:0] expect_mask;
    bit expect_slverr;
  endclass
  // verilator lint_on DECLFILENAME

  class rlb_tb_env;
    virtual rlb_tb_if vif;
    build_t build;
    string name = "unnamed";
    int unload_latency;
    int tree_stages;
    longint watchdog_cycles = 200000;
    bit failed;
    int errors;
    string first_error;
    bit verbose;

    // APB master state
    localparam int APB_IDLE = 0;
    localparam int APB_SETUP = 1;
    localparam int APB_ACCESS = 2;
    apb_txn apb_queue[$];
    apb_txn apb_current;
    int apb_state;
    int apb_max_idle = 3;

    // Safety-manager pulses and resets by cycle
    bit sm_start_at[longint];
    bit sm_abort_at[longint];
    bit reset_at[longint];

    // APB writes driven in reset, by the cycle of their setup phase, and the setups of reads
    bit [15:0] reset_write_addr[longint];
    bit [31:0] reset_write_data[longint];
    bit reset_read_at[longint];

    // Register mirror
    bit [31:0] staging[64];
    bit [63:0] seeds[16];
    bit lock;
    bit [6:0] irq_enable;
    bit [6:0] irq_enable_prev;
    bit [6:0] irq_enable_now;
    bit [6:0] irq_status;
    bit [6:0] irq_status_prev;
    bit [6:0] irq_clear_pending;
    bit [63:0] sig_captured;
    bit sig_captured_known = 1'b1;

    // Requests of the previous and the current cycle
    bit pend_apb_start;
    bit pend_apb_abort;
    bit pend_sm_start;
    bit pend_sm_abort;
    bit cur_apb_start;
    bit cur_apb_abort;
    bit cur_sm_start;
    bit cur_sm_abort;
    bit sm_start_prev;
    bit sm_abort_prev;

    // Current or last session
    bit sess_valid;
    bit sess_checked;
    bit sess_accepted;
    bit sess_from_sm;
    bit sess_aborted;
    longint sess_r;
    longint sess_b;
    longint sess_e;
    longint sess_q;
    bit [31:0] sess_cfg_error;

    // Last cycle of a session that a new start's record has replaced
    longint tail_cycle = -1;
    int tail_se;
    int tail_ce;
    int tail_active;
    int tail_kind;
    int tail_phase;
    int tail_index;
    bit [31:0] shadow[64];
    int sessions_accepted;
    int sessions_refused;
    int starts_ignored;

    // Expected ports and status
    bit exp_done;
    bit exp_pass;
    bit exp_fail;
    bit [31:0] exp_chan;
    bit [10:0] exp_flags;
    bit [31:0] exp_cfg_error;
    longint abort_idle_at = -1;
    bit [6:0] control_events;

    // Unload results by the cycle they become visible
    longint chan_cycle[$];
    bit [31:0] chan_value[$];
    longint sig_cycle[$];
    bit [63:0] sig_value[$];
    bit sig_known = 1'b1;
    bit [63:0] sig_reset_value;
    bit [63:0] final_signature;
    bit final_pass;

    // Observed shift phases of the current session
    longint first_pulses[$];
    bit last_pulse_was_shift;
    longint enabled_cycles[8];
    longint shift_pulses_checked;

    // History mirror, snapshots pending by the cycle whose end writes them
    bit [63:0] hist_words[HIST_ENTRIES];
    bit hist_known[HIST_ENTRIES];
    int hist_count;
    int hist_model_count;
    longint hist_event_cycle[$];
    int hist_event_entry[$];
    bit [63:0] hist_event_value[$];

    function new(virtual rlb_tb_if bus, build_t params);
      vif = bus;
      build = params;
    endfunction

    // Report the first failure and stop
    function void fail(string reason);
      if (failed) return;
      failed = 1'b1;
      $display("[%0d] ERROR %s", vif.cycle, reason);
      $display("TEST FAILED %s: %s", name, reason);
      $fatal(1, "test failed");
    endfunction

    // Record a failure and let the test go on, so later checks still run
    function void error(string reason);
      $display("[%0d] ERROR %s", vif.cycle, reason);
      if (errors == 0) first_error = reason;
      errors++;
    endfunction

    function void note(string text);
      $display("[%0d] %s", vif.cycle, text);
    endfunction

    function bit [7:0] domain_mask();
      return 8'((1 << build.num_domains) - 1);
    endfunction

    function bit [63:0] width_mask(int width);
      return (width >= 64) ? 64'hFFFF_FFFF_FFFF_FFFF : ((64'd1 << width) - 1);
    endfunction

    // Seed reset value from the register description
    function bit [63:0] seed_reset(int entry);
      bit [15:0] lane = 16'(entry);
      return (64'h0123_4567_89AB_CDEF ^ {lane, lane, lane, lane}) & width_mask(build.decomp_width);
    endfunction

    function bit [31:0] build_register(bit [15:0] addr);
      int fanin = (build.num_chains + build.num_channels - 1) / build.num_channels;
      int stages = (fanin <= 64) ? 1 : 2;
      case (addr)
        ADDR_ID: return 32'h524C_4231;
        ADDR_BUILD0: return 32'(build.num_chains) | (32'(build.max_chain_length) << 16);
        ADDR_BUILD1:
        return 32'(build.num_channels) | (32'(build.prpg_width) << 8) |
            (32'(build.misr_width) << 16) | (32'(build.decomp_width) << 24);
        ADDR_BUILD2:
        return 32'(build.num_domains) | (32'(build.num_groups) << 8) |
            (32'(build.seed_entries) << 16) | (32'(build.mask_entries) << 24);
        ADDR_BUILD3: return 32'(build.longest_chain) | (32'(stages) << 16);
        default: return 0;
      endcase
    endfunction

    // Writable bits of each staging register
    function bit [31:0] field_mask(bit [15:0] addr);
      int groups_low = (build.num_groups > 16) ? 16 : build.num_groups;
      int groups_high = (build.num_groups > 16) ? build.num_groups - 16 : 0;
      case (addr)
        ADDR_IRQ_ENABLE: return 32'h0000_007F;
        ADDR_SESSION_CFG: return 32'h0007_03F1;
        ADDR_CAPTURE_CFG: return 32'h0F13_00FF | (32'(domain_mask()) << 8);
        ADDR_SHIFT_LENGTH: return 32'h0000_1FFF;
        ADDR_PATTERN_COUNT: return 32'h01FF_FFFF;
        ADDR_RESEED_INTERVAL: return 32'h00FF_FFFF;
        ADDR_SEED_COUNT: return 32'h0000_001F;
        ADDR_MASK_INTERVAL: return 32'h00FF_FFFF;
        ADDR_MASK_COUNT: return 32'h0000_007F;
        ADDR_WARMUP: return 32'h0000_007F;
        ADDR_HISTORY_CFG: return 32'h0000_011F;
        ADDR_WEIGHT0: return 32'(width_mask(2 * groups_low));
        ADDR_WEIGHT1: return 32'(width_mask(2 * groups_high));
        ADDR_LOW_TOGGLE: return 32'(width_mask(build.num_groups));
        ADDR_GOLDEN_LO: return 32'hFFFF_FFFF;
        ADDR_GOLDEN_HI: return 32'hFFFF_FFFF;
        default: return 0;
      endcase
    endfunction

    function bit is_staging(bit [15:0] addr);
      return (addr >= ADDR_SESSION_CFG && addr <= ADDR_HISTORY_CFG) ||
          (addr >= ADDR_WEIGHT0 && addr <= ADDR_LOW_TOGGLE) ||
          addr == ADDR_GOLDEN_LO || addr == ADDR_GOLDEN_HI;
    endfunction

    function bit is_seed(bit [15:0] addr);
      return addr >= ADDR_SEED_BASE && addr < ADDR_SEED_BASE + 16'(8 * build.seed_entries);
    endfunction

    function bit is_mapped(bit [15:0] addr);
      return addr <= ADDR_BUILD3 || addr == ADDR_CTRL || addr == ADDR_STATUS ||
          addr == ADDR_CFG_ERROR || addr == ADDR_IRQ_STATUS || addr == ADDR_IRQ_ENABLE ||
          is_staging(addr) || addr == ADDR_SIG_LO || addr == ADDR_SIG_HI || is_seed(addr) ||
          addr == ADDR_HIST_COUNT || is_hist(addr);
    endfunction

    function bit is_hist(bit [15:0] addr);
      return addr >= ADDR_HIST_BASE && addr < ADDR_HIST_BASE + 16'(8 * HIST_ENTRIES);
    endfunction

    function bit [31:0] strobe_mask(bit [3:0] strb);
      return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    endfunction

    // Session state queries
    function bit busy(longint c);
      longint last;
      if (!sess_valid || c < sess_r + 2) return 0;
      if (sess_checked && sess_accepted) last = sess_e - 1;
      else last = sess_b - 1;
      if (sess_aborted && sess_q + 1 < last) last = sess_q + 1;
      return c <= last;
    endfunction

    function bit running(longint c);
      if (!sess_valid || !sess_checked || !sess_accepted) return 0;
      if (c < sess_b || c > sess_e) return 0;
      if (sess_aborted && c >= sess_q + 3) return 0;
      return 1;
    endfunction

    function bit [63:0] signature_at(longint c, output bit known);
      bit [63:0] value = sig_reset_value;
      known = sig_known;
      for (int n = 0; n < sig_cycle.size(); n++) begin
        if (sig_cycle[n] <= c) value = sig_value[n];
      end
      if (sess_valid && c >= sess_r + 1 && c < sess_b) known = 0;
      if (sess_valid && sess_aborted && c >= sess_q + 1) known = 0;
      return value;
    endfunction

    // Predict one APB access at its decision cycle and apply a write
    function void decide(apb_txn t, longint c);
      bit [15:0] addr = t.addr & 16'hFFFC;
      int index = int'(addr) >> 2;
      bit [31:0] bytes = strobe_mask(t.strb);
      bit known;
      t.decision = c;
      t.expect_slverr = 0;
      t.expect_mask = 32'hFFFF_FFFF;
      t.expect_data = 0;
      if (is_mask(addr)) begin
        decide_mask(t, c);
        return;
      end
      if (!is_mapped(addr)) begin
        t.expect_slverr = 1;
        t.expect_mask = 0;
        return;
      end
      if (t.write) begin
        t.expect_mask = 0;
        if (addr == ADDR_CTRL) begin
          if (lock) begin
            t.expect_slverr = 1;
            return;
          end
          if (t.strb[0] && t.data[0]) cur_apb_start = 1;
          if (t.strb[0] && t.data[1]) cur_apb_abort = 1;
          if (t.strb[1] && t.data[8]) lock = 1;
        end else if (addr == ADDR_IRQ_STATUS) begin
          irq_clear_pending |= 7'(t.data & bytes);
        end else if (addr == ADDR_IRQ_ENABLE) begin
          irq_enable = 7'(((32'(irq_enable) & ~bytes) | (t.data & bytes)) & field_mask(addr));
        end else if (is_staging(addr)) begin
          if (lock) begin
            t.expect_slverr = 1;
            return;
          end
          staging[index] = ((staging[index] & ~bytes) | (t.data & bytes)) & field_mask(addr);
        end else if (is_seed(addr)) begin
          int entry = (int'(addr) - int'(ADDR_SEED_BASE)) >> 3;
          bit [63:0] old_value = seeds[entry];
          if (lock || busy(c)) begin
            t.expect_slverr = 1;
            return;
          end
          if (addr[2]) begin
            seeds[entry][63:32] = (old_value[63:32] & ~bytes) | (t.data & bytes);
          end else begin
            seeds[entry][31:0] = (old_value[31:0] & ~bytes) | (t.data & bytes);
          end
          seeds[entry] &= width_mask(build.decomp_width);
        end
        return;
      end

      // Reads
      if (addr <= ADDR_BUILD3) begin
        t.expect_data = build_register(addr);
      end else if (addr == ADDR_CTRL) begin
        t.expect_data = 32'(lock) << 8;
      end else if (addr == ADDR_STATUS) begin
        t.expect_data = 32'(status_value(c));
        t.expect_mask = 32'h7FF;
      end else if (addr == ADDR_CFG_ERROR) begin
        t.expect_data = exp_cfg_error;
      end else if (addr == ADDR_IRQ_STATUS) begin
        t.expect_data = 32'(irq_status);
      end else if (addr == ADDR_IRQ_ENABLE) begin
        t.expect_data = 32'(irq_enable);
      end else if (is_staging(addr)) begin
        t.expect_data = staging[index];
      end else if (addr == ADDR_SIG_LO) begin
        bit [63:0] value = signature_at(c, known) & width_mask(build.misr_width);
        t.expect_data = value[31:0];
        if (!known) t.expect_mask = 0;
        sig_captured = value;
        sig_captured_known = known;
      end else if (addr == ADDR_SIG_HI) begin
        t.expect_data = sig_captured[63:32];
        if (!sig_captured_known) t.expect_mask = 0;
      end else if (is_seed(addr)) begin
        int entry = (int'(addr) - int'(ADDR_SEED_BASE)) >> 3;
        t.expect_data = addr[2] ? seeds[entry][63:32] : seeds[entry][31:0];
      end else if (addr == ADDR_HIST_COUNT) begin
        t.expect_data = 32'(hist_count);
      end else if (is_hist(addr)) begin
        int entry = (int'(addr) - int'(ADDR_HIST_BASE)) >> 3;
        bit [63:0] value = hist_words[entry] & width_mask(build.misr_width);
        t.expect_data = addr[2] ? value[63:32] : value[31:0];
        if (!hist_known[entry]) begin
          t.expect_mask = (addr[2] && build.misr_width <= 32) ? 32'hFFFF_FFFF : 0;
        end
      end
    endfunction

    function bit [10:0] status_value(longint c);
      bit [10:0] value = exp_flags;
      value[ST_BUSY] = busy(c);
      value[ST_DONE] = exp_done;
      value[ST_PASS] = exp_pass;
      value[ST_FAIL] = exp_fail;
      return value;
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
            fail($sformatf("pready is high in the first access cycle of 0x%03h", apb_current.addr));
          end
          decide(apb_current, c);
          apb_state = APB_ACCESS;
        end
        default: begin
          apb_txn t = apb_current;
          if (vif.pready !== 1'b1 && mask_wait(t, c)) return;
          note_mask_completion(t, c);
          if (vif.pready !== 1'b1) begin
            fail($sformatf("pready is low in the completion cycle of 0x%03h (single wait state)",
                           t.addr));
          end
          t.rdata = vif.prdata;
          t.slverr = vif.pslverr;
          if (t.slverr !== t.expect_slverr) begin
            fail($sformatf("pslverr %0d, expected %0d, %s 0x%03h data 0x%08h decision cycle %0d",
                           t.slverr, t.expect_slverr, t.write ? "write" : "read", t.addr, t.data,
                           t.decision));
          end
          if (!t.write && ((t.rdata ^ t.expect_data) & t.expect_mask) != 0) begin
            fail($sformatf("read 0x%03h returned 0x%08h, expected 0x%08h (mask 0x%08h), decision cycle %0d",
                           t.addr, t.rdata, t.expect_data, t.expect_mask, t.decision));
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

    // Step the model's session control through cycle c and take its ports, flags and events
    function int control_step(longint c);
      int requests = 0;
      int outcome;
      bit [10:0] status;
      if (pend_apb_start) requests |= REQ_APB_START;
      if (pend_sm_start) requests |= REQ_SM_START;
      if (pend_apb_abort || pend_sm_abort) requests |= REQ_ABORT;
      if (rlb_model_ctrl_busy(c) != int'(busy(c))) begin
        fail($sformatf("cycle %0d: the testbench's busy window (%0d) differs from the model's",
                       c, busy(c)));
      end
      outcome = rlb_model_ctrl_cycle(c, requests);
      status = 11'(rlb_model_ctrl_status());
      exp_done = status[ST_DONE];
      exp_pass = status[ST_PASS];
      exp_fail = status[ST_FAIL];
      exp_flags[ST_SM_MISSED:ST_ABORTED] = status[ST_SM_MISSED:ST_ABORTED];
      exp_cfg_error = 32'(rlb_model_ctrl_cfg_error());
      control_events = 7'(rlb_model_ctrl_events());
      if (control_events[IRQ_DONE]) begin
        final_pass = status[ST_PASS];
        if (status[ST_ABORTED]) note("done rises with fail for an aborted session");
        else if (final_pass) note("done rises with pass");
        else note("done rises with fail");
      end
      return outcome;
    endfunction

    // Follow the arbitration of the requests of the previous cycle
    function void arbitrate(longint c);
      int outcome = control_step(c);
      int starts = int'(pend_apb_start) + int'(pend_sm_start);
      bit missed = (outcome & ARB_SM_MISSED) != 0;

      // Record an abort that acts, which wins over the starts of its cycle
      if ((outcome & ARB_ABORT) != 0) begin
        sess_aborted = 1;
        sess_q = c - 1;
        abort_idle_at = c + 2;
        if (rlb_model_ctrl_claim() != 0 || missed) begin
          note($sformatf("abort acts, Q = %0d, with a claim of the safety manager", sess_q));
        end else begin
          note($sformatf("abort acts, Q = %0d", sess_q));
        end
        hist_abort(sess_q);
      end
      if ((outcome & ARB_IDLE_ABORT) != 0) note("abort finds the block idle and does nothing");
      if ((outcome & ARB_START) != 0) starts--;
      for (int n = 0; n < starts; n++) ignore_start(c, missed && pend_sm_start && n == 0);
      if ((outcome & ARB_START) == 0) return;

      // Predict Q + 2 of an aborted session, or its cycle E, from its own record
      if (running(c)) begin
        int done_model;
        void'(rlb_model_cycle(c - sess_b, tail_se, tail_ce, tail_active, done_model, tail_kind,
                              tail_phase, tail_index));
        if (sess_aborted && c == sess_q + 2 && c == sess_e) tail_active = 0;
        tail_cycle = c;
      end

      // Open a new session record
      sess_valid = 1;
      sess_checked = 0;
      sess_accepted = 0;
      sess_from_sm = (outcome & ARB_FROM_SM) != 0;
      sess_aborted = 0;
      sess_r = c - 1;
      sess_b = c + 3;
      sess_e = -1;
      sess_q = -1;
      shadow = staging;
      note($sformatf("%s start wins arbitration, R = %0d", sess_from_sm ? "sm" : "APB", sess_r));
    endfunction

    function void ignore_start(longint c, bit missed_sm);
      starts_ignored++;
      note($sformatf("start ignored in arbitration cycle %0d%s", c,
                     missed_sm ? " (sm_start missed)" : ""));
    endfunction

    function bit [31:0] shadow_at(bit [15:0] addr);
      return shadow[6'(addr>>2)];
    endfunction

    // Check the configuration in cycle R + 2
    function void check_session(longint c);
      bit [31:0] causes;
      rlb_model_set_registers(shadow_at(ADDR_SESSION_CFG), shadow_at(ADDR_CAPTURE_CFG),
                            shadow_at(ADDR_SHIFT_LENGTH), shadow_at(ADDR_PATTERN_COUNT),
                            shadow_at(ADDR_RESEED_INTERVAL), shadow_at(ADDR_SEED_COUNT),
                            shadow_at(ADDR_WEIGHT0), shadow_at(ADDR_WEIGHT1),
                            shadow_at(ADDR_LOW_TOGGLE), shadow_at(ADDR_GOLDEN_LO),
                            shadow_at(ADDR_GOLDEN_HI));
      for (int e = 0; e < build.seed_entries; e++) rlb_model_set_seed(e, longint'(seeds[e]));
      rlb_model_set_mask_config(shadow_at(ADDR_MASK_INTERVAL), shadow_at(ADDR_MASK_COUNT));
      rlb_model_set_history(shadow_at(ADDR_HISTORY_CFG));
      det_configure();
      causes = 32'(rlb_model_check_config(int'(sess_from_sm)));
      sess_checked = 1;
      sess_cfg_error = causes;
      sess_accepted = (causes == 0);
      if (sess_accepted) begin
        det_accept();
        rlb_model_start();
        sess_e = sess_b + rlb_model_end_cycle();
        rlb_model_ctrl_check(0, sess_e);
        sessions_accepted++;
        note($sformatf("session accepted, B = %0d, E = %0d, period %0d", sess_b, sess_e,
                       rlb_model_period()));
      end else begin
        rlb_model_ctrl_check(int'(causes), -1);
        sessions_refused++;
        note($sformatf("start refused, CFG_ERROR 0x%03h", causes));
      end
    endfunction

    // Data-path events that become visible in cycle c. Session control gives the result, the
    // session flags and their events after this.
    function bit [6:0] session_events(longint c);
      bit [6:0] events = 0;
      if (c == abort_idle_at) begin
        exp_chan = 0;
        chan_cycle.delete();
        chan_value.delete();
      end

      // Clear the data-path flags from R + 2 of a start that won arbitration
      if (sess_valid && c == sess_r + 2) begin
        exp_flags[ST_ZERO_GUARD] = 0;
        hist_start();
      end
      events |= hist_write(c);

      if (sess_valid && sess_checked && c == sess_b && !(sess_aborted && sess_q + 2 < sess_b)) begin
        first_pulses.delete();
        last_pulse_was_shift = 0;
        if (sess_accepted) begin
          exp_chan = 0;
          chan_cycle.delete();
          chan_value.delete();
          sig_cycle.delete();
          sig_value.delete();
          sig_reset_value = 0;
          sig_known = 1;
        end
      end

      // Give session control the signature comparison in E, before it steps
      if (sess_valid && sess_checked && sess_accepted && c == sess_e) begin
        int match = rlb_model_expect_pass(0);
        final_signature = 64'(rlb_model_signature());
        rlb_model_ctrl_set_match(match);
        if (!sess_aborted) begin
          // The cycle in which the zero guard shows is not specified, so it is checked from E on
          if (rlb_model_zero_guard() != 0) begin
            exp_flags[ST_ZERO_GUARD] = 1;
            events[IRQ_ZERO_GUARD] = 1;
          end
          note($sformatf("session end, signature 0x%016h, golden %s", final_signature,
                         (match != 0) ? "equal" : "other"));
        end
      end
      if (sess_valid && sess_aborted && c == sess_q + 3) begin
        sig_known = 0;
      end
      return events;
    endfunction

    // Compare every output of cycle c with the expectation
    function void check_outputs(longint c);
      int se_model;
      int ce_model;
      int active_model;
      int done_model;
      int kind;
      int phase;
      int index;
      bit [7:0] exp_se = 0;
      bit [7:0] exp_ce = 0;
      bit exp_active = 0;
      bit [7:0] mask = domain_mask();
      bit [7:0] se = vif.scan_en & mask;
      bit [7:0] ce = vif.cut_clk_en & mask;

      kind = PULSE_NONE;
      if (c == tail_cycle) begin
        exp_se = 8'(tail_se);
        exp_ce = 8'(tail_ce);
        exp_active = 1'(tail_active);
        kind = tail_kind;
        phase = tail_phase;
        index = tail_index;
      end else if (running(c)) begin
        void'(rlb_model_cycle(c - sess_b, se_model, ce_model, active_model, done_model, kind, phase,
                            index));
        exp_se = 8'(se_model);
        exp_ce = 8'(ce_model);
        exp_active = 1'(active_model);
        if (sess_aborted && c == sess_q + 2 && c == sess_e) exp_active = 0;
      end

      if (vif.bist_active !== exp_active || se !== exp_se || ce !== exp_ce) begin
        fail($sformatf("cycle %0d (B+%0d): bist_active %0d scan_en %02h cut_clk_en %02h, expected %0d %02h %02h",
                       c, c - sess_b, vif.bist_active, se, ce, exp_active, exp_se, exp_ce));
      end
      if (vif.done !== exp_done || vif.pass !== exp_pass || vif.fail !== exp_fail) begin
        fail($sformatf("cycle %0d (B+%0d): done/pass/fail %0d%0d%0d, expected %0d%0d%0d", c,
                       c - sess_b, vif.done, vif.pass, vif.fail, exp_done, exp_pass, exp_fail));
      end

      // Track first shift pulses for the period
      if ((ce & se) == mask && ce == mask) begin
        if (!last_pulse_was_shift) first_pulses.push_back(c);
        last_pulse_was_shift = 1;
      end else if ((ce & ~se) != 0) begin
        last_pulse_was_shift = 0;
      end

      // Loads and unloads of a shift pulse
      if (kind == PULSE_SHIFT) begin
        bit [2047:0] si;
        bit [31:0] chan;
        int model_phase;
        int model_pulse;
        bit [2047:0] diff;
        if (rlb_model_next_load(si, model_phase, model_pulse) == 0) begin
          fail($sformatf("model has no load for phase %0d pulse %0d", phase, index));
        end
        if (model_phase != phase || model_pulse != index) begin
          fail($sformatf("model load order phase %0d pulse %0d, timeline phase %0d pulse %0d",
                         model_phase, model_pulse, phase, index));
        end
        diff = (si ^ vif.chain_si) & ((2048'd1 << build.num_chains) - 1);
        if (diff != 0) begin
          int chain = 0;
          while (!diff[chain]) chain++;
          fail($sformatf("cycle %0d: chain_si[%0d] is %0d in S%0d pulse %0d, model %0d (%0d chains differ)",
                         c, chain, vif.chain_si[chain], phase, index, si[chain], $countones(diff)));
        end
        shift_pulses_checked++;
        det_check_care(phase, index);
        if (phase >= 1) begin
          rlb_model_unload(vif.chain_so, chan);
          hist_snapshot(c);
          chan_cycle.push_back(c + longint'(unload_latency));
          chan_value.push_back(chan);
          sig_cycle.push_back(c + longint'(unload_latency));
          sig_value.push_back(64'(rlb_model_signature()));
        end
      end

      // Channel outputs
      while (chan_cycle.size() > 0 && chan_cycle[0] <= c) begin
        void'(chan_cycle.pop_front());
        exp_chan = chan_value.pop_front();
      end
      if ((vif.chan_out & 32'(width_mask(build.num_channels))) !== exp_chan) begin
        fail($sformatf("cycle %0d (B+%0d): chan_out %0h, expected %0h", c, c - sess_b,
                       vif.chan_out, exp_chan));
      end

      // Interrupt line
      begin
        bit exp_irq = (irq_status_prev & irq_enable_prev) != 0;
        if (vif.irq !== exp_irq) begin
          fail($sformatf("cycle %0d: irq %0d, expected %0d (IRQ_STATUS %02h enable %02h)", c,
                         vif.irq, exp_irq, irq_status_prev, irq_enable_prev));
        end
      end
    endfunction

    // Return every register and expectation to its reset state
    function void reset_state();
      foreach (staging[n]) staging[n] = 0;
      for (int e = 0; e < 16; e++) seeds[e] = seed_reset(e);
      lock = 0;
      irq_enable = 0;
      irq_enable_prev = 0;
      irq_enable_now = 0;
      irq_status = 0;
      irq_status_prev = 0;
      irq_clear_pending = 0;
      sm_start_prev = 0;
      sm_abort_prev = 0;
      sig_captured = 0;
      sig_captured_known = 1;
      {pend_apb_start, pend_apb_abort, pend_sm_start, pend_sm_abort} = 0;
      {cur_apb_start, cur_apb_abort, cur_sm_start, cur_sm_abort} = 0;
      sess_valid = 0;
      sess_aborted = 0;
      exp_done = 0;
      exp_pass = 0;
      exp_fail = 0;
      exp_chan = 0;
      exp_flags = 0;
      exp_cfg_error = 0;
      abort_idle_at = -1;
      control_events = 0;
      rlb_model_ctrl_reset();
      chan_cycle.delete();
      chan_value.delete();
      sig_cycle.delete();
      sig_value.delete();
      sig_known = 1;
      sig_reset_value = 0;
      first_pulses.delete();
      last_pulse_was_shift = 0;
      hist_reset();
    endfunction

    // One clock cycle of the testbench, run in the low phase
    function void tick();
      longint c = vif.cycle;
      bit [6:0] events;

      if (c > watchdog_cycles) fail($sformatf("cycle watchdog expired at cycle %0d", c));
      settle_mask_write(c);

      // Clock gates: one CUT edge per enabled cycle
      for (int d = 0; d < build.num_domains; d++) begin
        if (vif.cut_edges[d] != enabled_cycles[d]) begin
          fail($sformatf("domain %0d took %0d edges for %0d enabled cycles", d, vif.cut_edges[d],
                         enabled_cycles[d]));
        end
        if (vif.cut_clk_en[d] === 1'b1) enabled_cycles[d]++;
      end

      // Reset cycles
      if (reset_at.exists(c)) begin
        // Drive the requests planned for reset cycles, which the block must ignore
        vif.psel = reset_write_addr.exists(c) || reset_write_addr.exists(c - 1);
        vif.penable = reset_write_addr.exists(c - 1);
        if (reset_write_addr.exists(c)) begin
          vif.paddr = reset_write_addr[c];
          vif.pwrite = !reset_read_at.exists(c);
          vif.pwdata = reset_write_data[c];
          vif.pstrb = 4'hF;
        end
        vif.sm_start = sm_start_at.exists(c);
        vif.sm_abort = sm_abort_at.exists(c);

        // The master is reset with rst_n, so it still drives its access in the first low cycle
        if (!reset_at.exists(c - 1) && apb_state != APB_IDLE) begin
          vif.psel = 1;
          vif.penable = 1;
        end
        if (apb_state != APB_IDLE) begin
          apb_current.complete = 1;
          apb_current.slverr = 1;
          apb_state = APB_IDLE;
        end
        // The synchronous reset takes effect at the end of the first low cycle
        if (reset_at.exists(c - 1) && (vif.pready !== 0 || vif.pslverr !== 0 ||
            (vif.scan_en & domain_mask()) !== 0 ||
            (vif.cut_clk_en & domain_mask()) !== 0 || vif.bist_active !== 0 || vif.done !== 0 ||
            vif.pass !== 0 || vif.fail !== 0 || vif.irq !== 0 || vif.chan_out !== 0 ||
            vif.prdata !== 0)) begin
          error($sformatf({"cycle %0d with rst_n low: pready %0d pslverr %0d scan_en %02h ",
                          "cut_clk_en %02h bist_active %0d done/pass/fail %0d%0d%0d irq %0d ",
                          "chan_out %0h prdata %08h, all must be zero"}, c, vif.pready,
                         vif.pslverr, vif.scan_en, vif.cut_clk_en, vif.bist_active, vif.done,
                         vif.pass, vif.fail, vif.irq, vif.chan_out, vif.prdata));
        end
        reset_state();
        return;
      end

      // Sessions and status visible in this cycle
      irq_status_prev = irq_status;
      irq_enable_prev = irq_enable_now;
      irq_enable_now = irq_enable;
      events = session_events(c);
      arbitrate(c);
      if (sess_valid && !sess_checked && c == sess_r + 2) check_session(c);
      irq_status = (irq_status & ~irq_clear_pending) | events | control_events;
      irq_clear_pending = 0;

      // Drive this cycle's inputs
      apb_stage(c);
      vif.sm_start = sm_start_at.exists(c);
      vif.sm_abort = sm_abort_at.exists(c);
      drive_channels(c);

      // Safety-manager requests are rising edges
      cur_sm_start = vif.sm_start && !sm_start_prev;
      sm_start_prev = vif.sm_start;
      cur_sm_abort = vif.sm_abort && !sm_abort_prev;
      sm_abort_prev = vif.sm_abort;

      check_outputs(c);

      pend_apb_start = cur_apb_start;
      pend_apb_abort = cur_apb_abort;
      pend_sm_start = cur_sm_start;
      pend_sm_abort = cur_sm_abort;
      {cur_apb_start, cur_apb_abort, cur_sm_start, cur_sm_abort} = 0;
    endfunction

    // Drive rst_n first and let the outputs settle before the rest of the cycle
    // Cycle 0 is not ticked, and from a random initial state cut_clk_en can be
    // high in it before the reset edge, so its CUT edges are taken as they come.
    task run();
      @(negedge vif.clk);
      for (int d = 0; d < build.num_domains; d++) enabled_cycles[d] = vif.cut_edges[d];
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

    // Step one edge at a time and read the count after it, because the count updates at the
    // edge that the wait resumes on
    task wait_until(longint target);
      while (vif.cycle < target) begin
        @(posedge vif.clk);
        #1;
      end
    endtask

    // Queue an APB transfer and wait for it
    task apb_access(apb_txn t);
      t.idle_before = ($urandom_range(3) == 0) ? 0 : int'($urandom_range(apb_max_idle));
      apb_queue.push_back(t);
      while (!t.complete) @(posedge vif.clk);
      #1;
    endtask

    task apb_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                   longint at_cycle = -1, output bit slverr);
      apb_txn t = new();
      t.addr = addr;
      t.write = 1;
      t.data = data;
      t.strb = strb;
      t.at_cycle = at_cycle;
      apb_access(t);
      slverr = t.slverr;
    endtask

    task write(bit [15:0] addr, bit [31:0] data);
      bit slverr;
      apb_write(addr, data, 4'hF, -1, slverr);
    endtask

    task read(bit [15:0] addr, output bit [31:0] data, input longint at_cycle = -1);
      apb_txn t = new();
      t.addr = addr;
      t.write = 0;
      t.strb = 4'($urandom);
      t.at_cycle = at_cycle;
      apb_access(t);
      data = t.rdata;
    endtask

    // Pulse the safety-manager inputs in a given cycle
    function void sm_start_pulse(longint at_cycle);
      sm_start_at[at_cycle] = 1;
    endfunction

    function void sm_abort_pulse(longint at_cycle);
      sm_abort_at[at_cycle] = 1;
    endfunction

    // Hold rst_n low for a number of cycles from a given cycle
    function void reset_pulse(longint from_cycle, int cycles);
      for (int n = 0; n < cycles; n++) reset_at[from_cycle+longint'(n)] = 1;
    endfunction

    // Plan an APB write whose setup and access cycles both fall in reset
    function void reset_write(longint setup_cycle, bit [15:0] addr, bit [31:0] data);
      if (!reset_at.exists(setup_cycle) || !reset_at.exists(setup_cycle + 1)) begin
        fail($sformatf("write planned in cycle %0d is not inside a reset", setup_cycle));
      end
      reset_write_addr[setup_cycle] = addr;
      reset_write_data[setup_cycle] = data;
    endfunction

    // Plan a setup phase in the last cycle of a reset. A master that is reset with rst_n never
    // drives the access phase of such a setup, so the bus shows it for this one cycle only.
    function void reset_edge_setup(longint setup_cycle, bit [15:0] addr, bit write_access,
                                   bit [31:0] data);
      if (!reset_at.exists(setup_cycle) || reset_at.exists(setup_cycle + 1)) begin
        fail($sformatf("setup planned in cycle %0d is not in the last cycle of a reset",
                       setup_cycle));
      end
      reset_write_addr[setup_cycle] = addr;
      reset_write_data[setup_cycle] = data;
      if (!write_access) reset_read_at[setup_cycle] = 1;
    endfunction

    `include "rlb_tb_mask_env.svh"
    `include "rlb_tb_det_env.svh"
    `include "rlb_tb_hist_env.svh"
  endclass

  `include "rlb_tb_tests.svh"
  `include "rlb_tb_mask_tests.svh"
  `include "rlb_tb_det_tests.svh"
  `include "rlb_tb_cut_tests.svh"
  `include "rlb_tb_topup_tests.svh"
  `include "rlb_tb_infield_tests.svh"
  `include "rlb_tb_plan_tests.svh"
  `include "rlb_tb_review_tests.svh"
  `include "rlb_tb_claim_tests.svh"
endpackage
// verilator lint_on UNUSEDSIGNAL
