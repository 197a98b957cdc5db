// SRAM BIST testbench drivers and scoreboards

// Model outputs are 32-bit ints of which only the low bits are used.
// verilator lint_off UNUSEDSIGNAL
package rlb_mbist_tb_pkg;
  import rlb_mbist_model_pkg::*;

  typedef struct {
    int num_mems;
    int rows[8];
    int col_mux[8];
    int dw[8];
    int sr[8];
    int si[8];
    int rl[8];
    int max_rl;
    int data_width;
    int num_bit_bg;
  } build_t;

  // Register offsets
  localparam bit [15:0] ADDR_ID = 16'h000;
  localparam bit [15:0] ADDR_BUILD = 16'h004;
  localparam bit [15:0] ADDR_CTRL = 16'h020;
  localparam bit [15:0] ADDR_STATUS = 16'h024;
  localparam bit [15:0] ADDR_CFG_ERROR = 16'h028;
  localparam bit [15:0] ADDR_IRQ_STATUS = 16'h030;
  localparam bit [15:0] ADDR_IRQ_ENABLE = 16'h034;
  localparam bit [15:0] ADDR_SESSION_CFG = 16'h040;
  localparam bit [15:0] ADDR_BACKGROUND = 16'h044;
  localparam bit [15:0] ADDR_PAUSE_CYCLES = 16'h048;
  localparam bit [15:0] ADDR_LOG_HEAD0 = 16'h050;
  localparam bit [15:0] ADDR_LOG_HEAD1 = 16'h054;
  localparam bit [15:0] ADDR_LOG_MASK_LO = 16'h058;
  localparam bit [15:0] ADDR_LOG_MASK_HI = 16'h05C;
  localparam bit [15:0] ADDR_LOG_COUNT = 16'h060;
  localparam bit [15:0] ADDR_LOG_DROPPED = 16'h064;
  localparam bit [15:0] ADDR_LOG_POP = 16'h068;
  localparam bit [15:0] ADDR_ALGO = 16'h080;
  localparam bit [15:0] ADDR_MEM = 16'h100;
  localparam bit [15:0] ADDR_REPAIR = 16'h200;

  // STATUS and IRQ_STATUS bits
  localparam int ST_SM_MISSED = 7;
  localparam int IRQ_START_IGNORED = 4;
  localparam int IRQ_LOG_DROP = 5;

  // Fail log depth
  localparam int LOG_ENTRIES = 16;

  // Session configuration fields
  localparam int CFG_ANALYSIS = 8;
  localparam int CFG_SERIAL = 9;
  localparam int CFG_FAST_ROW = 10;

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
    apb_txn intruder;
  endclass

  // A predicted session
  class session_rec;
    longint r;
    bit from_sm;
    longint abort_q = -1;
    bit [31:0] cfg_error;
    longint b;
    longint e;
    bit aborted;
    bit started;
    bit ended;
    longint cut_at = -1;
    bit repair_reset_seen;
    bit sm_missed;
    bit pops_seen;
    bit analysis;
    bit mirror_repair;
    bit pop_replay;
    int popped;
  endclass

  // An sm_start rise and the session it started, if any
  class sm_request;
    longint r;
    session_rec started;
    longint overtaken = -1;
  endclass
  // verilator lint_on DECLFILENAME

  class rlb_mbist_tb_env;
    virtual rlb_mbist_tb_if vif;
    build_t build;
    string name = "unnamed";
    longint watchdog_cycles = 3000000;
    int errors;
    int error_limit = 20;
    bit verbose;

    // APB master
    localparam int APB_IDLE = 0;
    localparam int APB_SETUP = 1;
    localparam int APB_ACCESS = 2;
    apb_txn apb_queue[$];
    apb_txn apb_current;
    int apb_state;
    int apb_max_idle = 2;

    // Planned pins by cycle
    bit sm_start_at[longint];
    bit sm_abort_at[longint];
    bit reset_at[longint];
    bit repair_reset_at[longint];

    // Register mirror
    bit [31:0] session_cfg;
    bit [31:0] background;
    bit [31:0] pause_cycles;
    bit [31:0] algo[16];
    bit [5:0] irq_enable;
    bit [5:0] irq_enable_prev;
    bit [5:0] irq_enable_now;
    bit [5:0] irq_status;
    bit [5:0] irq_status_prev;
    bit [5:0] irq_clear_pending;
    bit [5:0] irq_unknown;
    bit [5:0] irq_unknown_prev;
    bit lock;
    bit [31:0] repair_reg[8][3];
    bit [31:0] repair_prev[8][3];
    bit repair_write_pending;
    int repair_write_mem;
    int repair_write_slot;
    bit [31:0] repair_write_value;
    bit start_ignored_at[longint];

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

    // Sessions and the results that the block holds after them
    session_rec sess;
    session_rec pending;
    bit held_done;
    bit held_pass;
    bit held_fail;
    bit [31:0] held_status;
    bit [31:0] held_cfg_error;
    bit [31:0] held_mem_status[8];
    bit [31:0] held_mem_fails[8];
    bit [31:0] held_dropped;
    bit [31:0] log_words[$][4];
    int sessions_run;
    bit seen_active;
    bit seen_done;
    longint observed_begin = -1;
    longint observed_done = -1;

    // sm_start rises that still wait for a done rise
    sm_request sm_waiting[$];
    bit sm_done_prev;
    int sm_answered;

    // Start whose prediction waits for the arbitration cycle, after the last cycle of the
    // session before it
    longint chain_r = -1;
    bit chain_from_sm;
    longint chain_abort_q = -1;
    bit chain_pop_replay;
    session_rec chained;

    // Fail log replayed cycle by cycle for a session with pops
    bit [31:0] replay_log[$][4];
    longint replay_visible[$];
    int replay_mem[$];
    bit [31:0] replay_words[$][4];
    int replay_next;
    bit [31:0] replay_dropped;
    bit replay_pop_pending;
    bit replay_drop_now;

    // Pass timing collected from the model
    longint pass_first[$];
    longint pass_last_slot[$];
    longint pass_slots[$];
    int pass_kind[$];
    int pass_round[$];
    int pass_mems[$];

    function new(virtual rlb_mbist_tb_if bus, build_t params);
      vif = bus;
      build = params;
    endfunction

    // Record a failure and go on, so that later checks still report
    function void error(string reason);
      $display("[%0d] ERROR %s", vif.cycle, reason);
      errors++;
      if (errors > error_limit) begin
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

    function int clog2(int value);
      int bits = 0;
      while ((1 << bits) < value) bits++;
      return bits;
    endfunction

    // Row, address and IO index bits of a memory
    function int row_bits(int m);
      return (build.rows[m] > 2) ? clog2(build.rows[m]) : 1;
    endfunction

    function int addr_bits(int m);
      return row_bits(m) + clog2(build.col_mux[m]);
    endfunction

    function int io_bits(int m);
      return clog2(build.dw[m]);
    endfunction

    // Register map
    function int algo_index(bit [15:0] addr);
      return int'(addr[5:2]);
    endfunction

    function int head_index(bit [15:0] addr);
      return int'(addr[3:2]);
    endfunction

    function bit is_mem_reg(bit [15:0] addr, output int m, output int offset);
      m = int'(addr[6:4]);
      offset = int'(addr[3:0]);
      return addr >= ADDR_MEM && addr < ADDR_MEM + 16'(16 * build.num_mems);
    endfunction

    function bit is_repair(bit [15:0] addr, output int m, output int slot);
      m = int'(addr[6:4]);
      slot = int'(addr[3:2]);
      return addr >= ADDR_REPAIR && addr < ADDR_REPAIR + 16'(16 * build.num_mems) && slot < 3;
    endfunction

    function bit is_mapped(bit [15:0] addr);
      int m;
      int k;
      if (addr inside {ADDR_ID, ADDR_BUILD, ADDR_CTRL, ADDR_STATUS, ADDR_CFG_ERROR,
                       ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_SESSION_CFG, ADDR_BACKGROUND,
                       ADDR_PAUSE_CYCLES, ADDR_LOG_HEAD0, ADDR_LOG_HEAD1, ADDR_LOG_MASK_LO,
                       ADDR_LOG_MASK_HI, ADDR_LOG_COUNT, ADDR_LOG_DROPPED, ADDR_LOG_POP}) begin
        return 1;
      end
      if (addr >= ADDR_ALGO && addr < ADDR_ALGO + 16'h40) return 1;
      if (is_mem_reg(addr, m, k)) return 1;
      return addr >= ADDR_REPAIR && addr < ADDR_REPAIR + 16'(16 * build.num_mems);
    endfunction

    function bit is_config(bit [15:0] addr);
      int m;
      int k;
      return addr inside {ADDR_SESSION_CFG, ADDR_BACKGROUND, ADDR_PAUSE_CYCLES} ||
          (addr >= ADDR_ALGO && addr < ADDR_ALGO + 16'h40) || is_repair(addr, m, k);
    endfunction

    // Implemented bits of the writable registers
    function bit [31:0] background_mask();
      return 32'h0000_000F | (32'(width_mask(build.num_bit_bg)) << 8);
    endfunction

    function bit [31:0] repair_mask(int m, int slot);
      bit [31:0] mask = 0;
      if (slot < 2) begin
        if (slot < build.sr[m]) mask = 32'h8000_0000 | 32'(width_mask(row_bits(m)));
      end else begin
        for (int s = 0; s < build.si[m]; s++) begin
          mask |= (32'h80 | 32'(width_mask(io_bits(m)))) << (8 * s);
        end
      end
      return mask;
    endfunction

    function bit [31:0] strobe_mask(bit [3:0] strb);
      return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    endfunction

    function bit [31:0] merge(bit [31:0] old, bit [31:0] data, bit [3:0] strb, bit [31:0] mask);
      bit [31:0] bytes = strobe_mask(strb) & mask;
      return (old & ~bytes) | (data & bytes);
    endfunction

    function bit [31:0] build_word();
      return 32'(build.num_mems) | (32'(build.max_rl) << 8) | (32'(build.num_bit_bg) << 12) |
          (32'd16 << 16) | (32'd16 << 24);
    endfunction

    // Reset values of the registers that rst_n resets
    function void reset_registers();
      session_cfg = (32'd6 << 16) | 32'(width_mask(build.num_mems));
      background = 32'h1 | (32'(width_mask(build.num_bit_bg)) << 8);
      pause_cycles = 0;
      for (int e = 0; e < 16; e++) algo[e] = 0;
      algo[0] = 32'h0001_0000;
      algo[1] = 32'h000C_0004;
      algo[2] = 32'h0006_0004;
      algo[3] = 32'h000C_0006;
      algo[4] = 32'h0006_0006;
      irq_enable = 0;
      irq_enable_now = 0;
      irq_status = 0;
      irq_clear_pending = 0;
      irq_unknown = 0;
      lock = 0;
      held_done = 0;
      held_pass = 0;
      held_fail = 0;
      held_status = 0;
      held_cfg_error = 0;
      held_dropped = 0;
      for (int m = 0; m < 8; m++) begin
        held_mem_status[m] = 0;
        held_mem_fails[m] = 0;
      end
      log_words.delete();
      {pend_apb_start, pend_apb_abort, pend_sm_start, pend_sm_abort} = 0;
      {cur_apb_start, cur_apb_abort, cur_sm_start, cur_sm_abort} = 0;
      sm_start_prev = 0;
      sm_abort_prev = 0;
      start_ignored_at.delete();
    endfunction

    // Session windows
    function bit busy(longint c);
      if (sess == null || !sess.started) return 0;
      if (sess.cut_at >= 0 && c > sess.cut_at) return 0;
      return c >= sess.r + 2 && c < sess.e;
    endfunction

    function bit in_window(longint c);
      if (sess == null || !sess.started) return 0;
      if (sess.cut_at >= 0 && c > sess.cut_at) return 0;
      return c >= sess.r && c <= sess.e;
    endfunction

    function bit live(longint c);
      return in_window(c) && c >= sess.r + 2 && c < sess.e;
    endfunction

    // Value of a register during cycle d, with the bits that can be checked
    function bit [31:0] read_value(bit [15:0] addr, longint d, output bit [31:0] mask);
      int m;
      int k;
      mask = '1;
      if (is_repair(addr, m, k)) return repair_reg[m][k];
      if (is_mem_reg(addr, m, k)) begin
        case (k)
          0: return live(d) ? 0 : held_mem_status[m];
          4: begin
            if (live(d)) return 32'(mbm_mem_fails_at(m, d));
            return held_mem_fails[m];
          end
          8: return 32'(build.rows[m]) | (32'(build.col_mux[m]) << 16) | (32'(build.dw[m]) << 24);
          12: return 32'(build.sr[m]) | (32'(build.si[m]) << 4) | (32'(build.rl[m]) << 8);
          default: return 0;
        endcase
      end
      if (addr >= ADDR_ALGO && addr < ADDR_ALGO + 16'h40) return algo[algo_index(addr)];
      case (addr)
        ADDR_ID: return 32'h524C_4D42;
        ADDR_BUILD: return build_word();
        ADDR_CTRL: return 32'(lock) << 8;
        ADDR_STATUS: begin
          if (live(d)) return 32'(mbm_status_at(d));
          return held_status;
        end
        ADDR_CFG_ERROR: return live(d) ? 0 : held_cfg_error;
        ADDR_IRQ_STATUS: begin
          mask = ~32'(irq_unknown);
          return 32'(irq_status);
        end
        ADDR_IRQ_ENABLE: return 32'(irq_enable);
        ADDR_SESSION_CFG: return session_cfg;
        ADDR_BACKGROUND: return background;
        ADDR_PAUSE_CYCLES: return pause_cycles;
        ADDR_LOG_COUNT: begin
          if (live(d) && sess.pop_replay) return 32'(replay_log.size());
          if (live(d)) begin
            if (sess.pops_seen) mask = 0;
            return 32'(mbm_log_count_at(d));
          end
          return 32'(log_words.size());
        end
        ADDR_LOG_DROPPED: begin
          if (live(d) && sess.pop_replay) return replay_dropped;
          return live(d) ? 32'(mbm_log_dropped_at(d)) : held_dropped;
        end
        ADDR_LOG_HEAD0, ADDR_LOG_HEAD1, ADDR_LOG_MASK_LO, ADDR_LOG_MASK_HI: begin
          if (live(d) && sess.pop_replay) begin
            if (replay_log.size() == 0) return 0;
            return replay_log[0][head_index(addr)];
          end
          if (live(d)) begin
            int h0;
            int h1;
            int lo;
            int hi;
            bit [31:0] words[4];
            if (sess.pops_seen) mask = 0;
            if (mbm_log_count_at(d) == 0) return 0;
            void'(mbm_log_entry(0, h0, h1, lo, hi));
            words = '{h0, h1, lo, hi};
            return words[head_index(addr)];
          end
          if (log_words.size() == 0) return 0;
          return log_words[0][head_index(addr)];
        end
        default: return 0;
      endcase
    endfunction

    // Decide an access in its first access cycle and apply a write
    function void decide(apb_txn t, longint d);
      bit [15:0] addr = {t.addr[15:2], 2'b00};
      int m;
      int k;
      bit repair_access = is_repair(addr, m, k);
      t.decision = d;
      t.expect_slverr = !is_mapped(addr) || (repair_access && reset_at_repair(d)) ||
          (t.write && addr == ADDR_CTRL && lock) ||
          (t.write && is_config(addr) && (busy(d) || lock));
      t.expect_mask = '1;
      t.expect_data = 0;
      if (t.expect_slverr) t.expect_mask = 0;
      else if (!t.write) t.expect_data = read_value(addr, d, t.expect_mask);
      if (!t.write || t.expect_slverr) return;

      // Writes take effect at the end of the decision cycle
      if (is_repair(addr, m, k)) begin
        repair_write_pending = 1;
        repair_write_mem = m;
        repair_write_slot = k;
        repair_write_value = merge(repair_reg[m][k], t.data, t.strb, repair_mask(m, k));
        return;
      end
      if (addr >= ADDR_ALGO && addr < ADDR_ALGO + 16'h40) begin
        algo[algo_index(addr)] = merge(algo[algo_index(addr)], t.data, t.strb, 32'hFFFF_001F);
        return;
      end
      case (addr)
        ADDR_CTRL: begin
          if (t.strb[0] && t.data[0]) cur_apb_start = 1;
          if (t.strb[0] && t.data[1]) cur_apb_abort = 1;
          if (t.strb[1] && t.data[8]) lock = 1;
        end
        ADDR_IRQ_STATUS: if (t.strb[0]) irq_clear_pending = 6'(t.data);
        ADDR_IRQ_ENABLE: irq_enable = 6'(merge(32'(irq_enable), t.data, t.strb, 32'h3F));
        ADDR_SESSION_CFG: session_cfg = merge(session_cfg, t.data, t.strb, 32'h001F_07FF);
        ADDR_BACKGROUND: background = merge(background, t.data, t.strb, background_mask());
        ADDR_PAUSE_CYCLES: pause_cycles = merge(pause_cycles, t.data, t.strb, '1);
        ADDR_LOG_POP: begin
          if (t.strb[0] && t.data[0]) begin
            if (live(d) && sess.pop_replay) replay_pop_pending = 1;
            else if (live(d)) sess.pops_seen = 1;
            else if (log_words.size() > 0) void'(log_words.pop_front());
          end
        end
        default: ;
      endcase
    endfunction

    function bit reset_at_repair(longint d);
      return repair_reset_at.exists(d);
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

          // Break the protocol on purpose: a new setup phase in place of the access phase
          if (apb_current.intruder != null) begin
            vif.penable = 0;
            vif.paddr = apb_current.intruder.addr;
            vif.pwrite = apb_current.intruder.write;
            note($sformatf("setup of 0x%03h inside the open access to 0x%03h",
                           apb_current.intruder.addr, apb_current.addr));
          end
          if (vif.pready !== 1'b0) error($sformatf("pready high in the first access cycle of 0x%03h",
                                                   apb_current.addr));
          decide(apb_current, c);
          apb_state = APB_ACCESS;
        end
        default: begin
          apb_txn t = apb_current;
          vif.penable = 1;
          if (vif.pready !== 1'b1) begin
            error($sformatf("pready low in the completion cycle of 0x%03h", t.addr));
          end
          t.rdata = vif.prdata;
          t.slverr = vif.pslverr;
          if (t.slverr !== t.expect_slverr) begin
            error($sformatf("pslverr %0d, expected %0d, %s 0x%03h data 0x%08h strb %h decision %0d",
                            t.slverr, t.expect_slverr, t.write ? "write" : "read", t.addr, t.data,
                            t.strb, t.decision));
          end
          if (!t.write && ((t.rdata ^ t.expect_data) & t.expect_mask) != 0) begin
            error($sformatf("read 0x%03h returned 0x%08h, expected 0x%08h (mask 0x%08h), decision %0d",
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

    // Arbitrate the requests of the previous cycle
    function void arbitrate(longint c);
      bit draining = sess != null && sess.aborted && sess.abort_q >= 0 && c > sess.abort_q + 1;
      bit abort_acts = (pend_apb_abort || pend_sm_abort) && busy(c) && !draining;
      bit any_start = pend_apb_start || pend_sm_start;
      if (abort_acts && sess.abort_q != c - 1) begin
        error($sformatf("abort of cycle %0d acts but the session was predicted with abort %0d",
                        c - 1, sess.abort_q));
      end
      if (!any_start) return;
      if (abort_acts || busy(c)) begin
        start_ignored_at[c+1] = 1;
        if (pend_sm_start) begin
          sess.sm_missed = 1;
          mbm_note_sm_missed(c - 1);
          if (abort_acts) note("sm_start lost to an abort");
          else note("sm_start ignored while busy");
        end
        return;
      end
      if (pend_sm_start && pend_apb_start) start_ignored_at[c+1] = 1;
      if (pending == null || pending.r != c - 1 || pending.from_sm != pend_sm_start) begin
        fail($sformatf("start of cycle %0d wins arbitration but no session was predicted for it",
                       c - 1));
      end
      sess = pending;
      pending = null;
      sess.started = 1;
      foreach (sm_waiting[i]) begin
        if (sm_waiting[i].r == sess.r && sess.from_sm) sm_waiting[i].started = sess;
        else if (sm_waiting[i].r < sess.r && sm_waiting[i].overtaken < 0) begin
          sm_waiting[i].overtaken = c;
        end
      end
      sessions_run++;
      if (sess.pop_replay) replay_load();
    endfunction

    // Take the model's fail events in the order in which they become visible
    function void replay_load();
      longint read_cycle;
      int m;
      longint mask;
      int row;
      int col;
      int tags;
      int logged;
      replay_log.delete();
      replay_visible.delete();
      replay_mem.delete();
      replay_words.delete();
      replay_next = 0;
      replay_dropped = 0;
      replay_pop_pending = 0;
      for (int i = 0; i < mbm_event_count(); i++) begin
        longint visible;
        int place;
        void'(mbm_event(i, read_cycle, m, mask, row, col, tags, logged));
        visible = read_cycle + longint'(build.rl[m]) + 3;
        place = replay_visible.size();
        while (place > 0 && (replay_visible[place-1] > visible ||
                             (replay_visible[place-1] == visible && replay_mem[place-1] > m))) begin
          place--;
        end
        replay_visible.insert(place, visible);
        replay_mem.insert(place, m);
        replay_words.insert(place, '{32'(tags) | 32'h8000_0000, 32'(row) | (32'(col) << 16),
                                     mask[31:0], mask[63:32]});
      end
    endfunction

    // Log as it shows in cycle c: the head leaves for a pop of cycle c - 1, and the
    // lowest-numbered event that shows in c is taken when the log was not full in c - 1
    function void replay_step(longint c);
      bit taken = 0;
      bit was_full = replay_log.size() >= LOG_ENTRIES;
      bit was_empty = replay_log.size() == 0;
      replay_drop_now = 0;
      if (sess == null || !sess.pop_replay || !sess.started || sess.ended) begin
        replay_pop_pending = 0;
        return;
      end
      if (replay_pop_pending && !was_empty) begin
        void'(replay_log.pop_front());
        sess.popped++;
      end
      replay_pop_pending = 0;
      while (replay_next < replay_visible.size() && replay_visible[replay_next] <= c) begin
        if (replay_visible[replay_next] == c && !taken && !was_full) begin
          replay_log.push_back(replay_words[replay_next]);
          taken = 1;
        end else begin
          replay_dropped++;
          replay_drop_now = 1;
        end
        replay_next++;
      end
    endfunction

    // Take the results of a session in the cycle in which they show
    function void capture_results(longint c);
      int h0;
      int h1;
      int lo;
      int hi;
      held_status = 32'(mbm_status());
      held_cfg_error = 32'(mbm_cfg_error());
      held_dropped = 32'(mbm_log_dropped());
      for (int m = 0; m < build.num_mems; m++) begin
        held_mem_status[m] = 32'(mbm_mem_status(m));
        held_mem_fails[m] = 32'(mbm_mem_fails(m));
      end
      if (sess.pops_seen) begin
        error("log popped during a session; the log mirror cannot follow");
      end
      log_words.delete();
      for (int i = 0; i < mbm_log_count(); i++) begin
        void'(mbm_log_entry(i, h0, h1, lo, hi));
        log_words.push_back('{h0, h1, lo, hi});
      end
      if (sess.pop_replay) begin
        held_dropped = replay_dropped;
        log_words = replay_log;
      end
      sess.ended = 1;
    endfunction

    // Repair registers after the commit at the end of a session
    function void commit_repair();
      for (int m = 0; m < build.num_mems; m++) begin
        bit [2:0] state = 3'(mbm_mem_status(m));
        bit committed = sess.analysis && (state == 1 || state == 2);
        for (int k = 0; k < 3; k++) begin
          if (sess.repair_reset_seen) begin
            if (committed) repair_reg[m][k] = 32'(mbm_repair_word(m, k));
          end else begin
            repair_reg[m][k] = 32'(mbm_repair_word(m, k));
          end
        end
      end
    endfunction

    // In cycle E of a repair session a memory that the commit writes already shows the
    // committed value, one cycle before its registers hold it
    function bit shows_commit(longint c, int m);
      bit [2:0] state;
      if (sess == null || !sess.started || c != sess.e || sess.cut_at >= 0) return 0;
      if (sess.aborted || sess.cfg_error != 0 || !sess.analysis) return 0;
      state = 3'(mbm_mem_status(m));
      return state == 1 || state == 2;
    endfunction

    // Compare the memory pins of one cycle
    function void check_pins(longint c);
      for (int m = 0; m < build.num_mems; m++) begin
        int test_en;
        int ce;
        int we;
        int addr;
        longint wdata;
        int row_en;
        int row_addr[2];
        int io_en;
        int io_index[2];
        bit [63:0] own_data = width_mask(build.dw[m]);
        bit [15:0] own_addr = 16'(width_mask(addr_bits(m)));
        bit [11:0] own_row = 12'(width_mask(row_bits(m)));
        bit [5:0] own_io = 6'(width_mask(io_bits(m)));
        bit use_mirror;
        string where = $sformatf("memory %0d cycle %0d", m, c);

        if (in_window(c) && !(sess.cut_at >= 0 && c > sess.cut_at)) begin
          if (mbm_expect(m, c, test_en, ce, we, addr, wdata, row_en, row_addr[0], row_addr[1],
                         io_en, io_index[0], io_index[1]) != 0) begin
            fail($sformatf("model has no expectation for %s", where));
          end
          use_mirror = (sess.repair_reset_seen || sess.mirror_repair) && test_en == 0;
        end else begin
          {test_en, ce, we, addr, wdata} = 0;
          use_mirror = 1;
        end
        if (use_mirror) begin
          bit [31:0] shown[3] = repair_prev[m];
          if (shows_commit(c, m)) begin
            for (int k = 0; k < 3; k++) shown[k] = 32'(mbm_repair_word(m, k));
          end
          row_en = 0;
          io_en = 0;
          for (int s = 0; s < 2; s++) begin
            row_en |= int'(shown[s][31]) << s;
            row_addr[s] = int'(shown[s][11:0]);
            io_en |= int'(shown[2][7+8*s]) << s;
            io_index[s] = int'(shown[2][8*s+:6]);
          end
        end

        if (vif.test_en[m] !== 1'(test_en) || vif.ce[m] !== 1'(ce) || vif.we[m] !== 1'(we)) begin
          error($sformatf("%s: test_en/ce/we %0d%0d%0d, expected %0d%0d%0d", where, vif.test_en[m],
                          vif.ce[m], vif.we[m], test_en, ce, we));
        end
        if (ce != 0 && (vif.addr[m] & own_addr) !== (16'(addr) & own_addr)) begin
          error($sformatf("%s: mem_addr 0x%0h, expected 0x%0h", where, vif.addr[m], addr));
        end
        if (ce != 0 && we != 0 && (vif.wdata[m] & own_data) !== (64'(wdata) & own_data)) begin
          error($sformatf("%s: mem_wdata 0x%0h, expected 0x%0h", where, vif.wdata[m],
                          64'(wdata) & own_data));
        end
        if ((vif.addr[m] & ~own_addr) != 0 || (vif.wdata[m] & ~own_data) != 0) begin
          error($sformatf("%s: lane bits above the memory's width are high (addr 0x%0h data 0x%0h)",
                          where, vif.addr[m], vif.wdata[m]));
        end
        for (int s = 0; s < 2; s++) begin
          bit exp_row_en = row_en[s] && s < build.sr[m];
          bit exp_io_en = io_en[s] && s < build.si[m];
          bit [11:0] exp_row = (s < build.sr[m]) ? 12'(row_addr[s]) & own_row : 0;
          bit [5:0] exp_io = (s < build.si[m]) ? 6'(io_index[s]) & own_io : 0;
          if (vif.row_en[m][s] !== exp_row_en || vif.row_addr[m][s] !== exp_row ||
              vif.io_en[m][s] !== exp_io_en || vif.io_index[m][s] !== exp_io) begin
            error($sformatf({"%s spare %0d: row_en %0d row 0x%0h io_en %0d io %0d, ",
                             "expected %0d 0x%0h %0d %0d%s"}, where, s, vif.row_en[m][s],
                            vif.row_addr[m][s], vif.io_en[m][s], vif.io_index[m][s], exp_row_en,
                            exp_row, exp_io_en, exp_io, use_mirror ? " (registers)" : ""));
          end
        end
      end
    endfunction

    // Compare the result ports of one cycle
    function void check_top(longint c);
      int bist_active = 0;
      int done = int'(held_done);
      int pass = int'(held_pass);
      int fail_port = int'(held_fail);
      bit irq = |(irq_status_prev & irq_enable_prev);
      if (in_window(c) && c >= sess.r + 2) begin
        void'(mbm_expect_top(c, bist_active, done, pass, fail_port));
        held_done = 1'(done);
        held_pass = 1'(pass);
        held_fail = 1'(fail_port);
      end
      if (vif.bist_active === 1'b1 && !seen_active) observed_begin = c;
      if (vif.done === 1'b1 && !seen_done) observed_done = c;
      seen_active = vif.bist_active === 1'b1;
      seen_done = vif.done === 1'b1;
      if (vif.bist_active !== 1'(bist_active) || vif.done !== 1'(done) || vif.pass !== 1'(pass) ||
          vif.fail !== 1'(fail_port)) begin
        error($sformatf("cycle %0d: bist_active/done/pass/fail %0d%0d%0d%0d, expected %0d%0d%0d%0d",
                        c, vif.bist_active, vif.done, vif.pass, vif.fail, bist_active, done, pass,
                        fail_port));
      end
      if ((irq_unknown_prev & irq_enable_prev) == 0 && vif.irq !== irq) begin
        error($sformatf("cycle %0d: irq %0d, expected %0d (IRQ_STATUS %02h enable %02h)", c,
                        vif.irq, irq, irq_status_prev, irq_enable_prev));
      end
    endfunction

    // Answer every waiting sm_start whose R + 2 has come with a done rise. Its done may
    // show pass only at the normal end of the session that the sm_start started, and it
    // must come no later than the arbitration cycle of the next start that wins.
    function void sm_scoreboard(longint c);
      bit rise = vif.done === 1'b1 && !sm_done_prev;
      sm_done_prev = vif.done === 1'b1;
      for (int i = 0; i < sm_waiting.size() && rise; i++) begin
        sm_request request = sm_waiting[i];
        session_rec started = request.started;
        if (c < request.r + 2) continue;
        if (vif.pass === 1'b1 && (started == null || started.aborted || started.cfg_error != 0 ||
                                  started.e != c)) begin
          error($sformatf("sm_start of cycle %0d answered by done with pass in %0d, but %s",
                          request.r, c, (started == null) ? "it was ignored" :
                          $sformatf("its session of cycle %0d did not end there", started.r)));
        end
        note($sformatf("sm_start of cycle %0d answered by done in %0d, %s", request.r, c,
                       (vif.pass === 1'b1) ? "pass" : "fail"));
        sm_answered++;
        sm_waiting.delete(i);
        i--;
      end
      for (int i = 0; i < sm_waiting.size(); i++) begin
        if (sm_waiting[i].overtaken < 0 || c < sm_waiting[i].overtaken) continue;
        error($sformatf("sm_start of cycle %0d has no done by cycle %0d, where a later start won",
                        sm_waiting[i].r, sm_waiting[i].overtaken));
        sm_waiting.delete(i);
        i--;
      end
    endfunction

    // Outputs in a cycle after rst_n took effect
    function void check_reset_outputs(longint c);
      if (vif.pready !== 0 || vif.pslverr !== 0 || vif.bist_active !== 0 || vif.done !== 0 ||
          vif.pass !== 0 || vif.fail !== 0 || vif.irq !== 0 || vif.prdata !== 0 ||
          (vif.test_en & 8'(width_mask(build.num_mems))) !== 0 ||
          (vif.ce & 8'(width_mask(build.num_mems))) !== 0 ||
          (vif.we & 8'(width_mask(build.num_mems))) !== 0) begin
        error($sformatf({"cycle %0d in reset: pready %0d pslverr %0d bist_active %0d done/pass/fail ",
                         "%0d%0d%0d irq %0d prdata %08h test_en %02h ce %02h we %02h"}, c,
                        vif.pready, vif.pslverr, vif.bist_active, vif.done, vif.pass, vif.fail,
                        vif.irq, vif.prdata, vif.test_en, vif.ce, vif.we));
      end
      check_pins(c);
    endfunction

    // Interrupt status of this cycle from the events that show in it
    function void update_irq(longint c);
      bit [5:0] events = 0;
      irq_status_prev = irq_status;
      irq_enable_prev = irq_enable_now;
      irq_enable_now = irq_enable;
      irq_unknown_prev = irq_unknown;
      if (in_window(c) && c >= sess.r + 2) begin
        events = 6'(mbm_irq_events(c));
        if (sess.pop_replay) events[IRQ_LOG_DROP] = replay_drop_now;
      end
      if (start_ignored_at.exists(c)) events[IRQ_START_IGNORED] = 1;
      irq_status = (irq_status & ~irq_clear_pending) | events;
      irq_unknown = irq_unknown & ~irq_clear_pending & ~events;
      irq_clear_pending = 0;
    endfunction

    // End-of-cycle updates of the repair registers
    function void update_repair(longint c);
      for (int m = 0; m < 8; m++) repair_prev[m] = repair_reg[m];

      // Commit at the end of cycle E - 1. An rst_n low in E - 1 has already cut the session,
      // and a repair_rst_n low in the same cycle clears the registers after it.
      if (sess != null && sess.started && !sess.ended && sess.cut_at < 0 && c + 1 == sess.e &&
          !sess.aborted && sess.cfg_error == 0) begin
        commit_repair();
      end
      if (repair_write_pending) begin
        repair_reg[repair_write_mem][repair_write_slot] = repair_write_value;
        repair_write_pending = 0;
      end
      if (repair_reset_at.exists(c)) begin
        for (int m = 0; m < 8; m++) repair_reg[m] = '{0, 0, 0};
        if (sess != null && in_window(c)) sess.repair_reset_seen = 1;
        if (pending != null) pending.repair_reset_seen = 1;
      end
    endfunction

    // One clock cycle of the testbench, run in the low phase
    function void tick();
      longint c = vif.cycle;
      bit chain_now;
      bit [31:0] staged_cfg[3];
      if (c > watchdog_cycles) fail($sformatf("cycle watchdog expired at cycle %0d", c));

      // Skip the cycles whose outputs still show the random initial state
      if (c < 2) begin
        vif.psel = 0;
        vif.penable = 0;
        vif.sm_start = 0;
        vif.sm_abort = 0;
        return;
      end
      vif.model_ready = 1;

      // Reset cycles
      if (reset_at.exists(c)) begin
        if (reset_at.exists(c - 1)) check_reset_outputs(c);
        else begin
          update_irq(c);
          check_pins(c);
          check_top(c);
          if (in_window(c)) begin
            sess.cut_at = c;
            note($sformatf("rst_n cuts the session of cycle %0d", sess.r));
          end
        end
        if (pending != null && pending.r <= c) pending = null;
        vif.psel = 0;
        vif.penable = 0;
        vif.sm_start = sm_start_at.exists(c);
        vif.sm_abort = sm_abort_at.exists(c);
        if (apb_state != APB_IDLE) begin
          apb_current.complete = 1;
          apb_current.slverr = 1;
          apb_state = APB_IDLE;
        end
        update_repair(c);
        reset_registers();
        sm_waiting.delete();
        sm_done_prev = 0;
        return;
      end

      // Results, interrupts and pins of this cycle
      replay_step(c);
      update_irq(c);
      // Check the last cycle of the session before the model predicts a chained start
      chain_now = chain_r >= 0 && c == chain_r + 1;
      if (!chain_now) arbitrate(c);
      if (sess != null && sess.started && !sess.ended && sess.cut_at < 0 && c == sess.e) begin
        capture_results(c);
      end
      check_pins(c);
      check_top(c);
      sm_scoreboard(c);

      // Staging registers before this cycle's decision
      staged_cfg = '{session_cfg, background, pause_cycles};

      // Drive this cycle's inputs
      apb_stage(c);
      vif.sm_start = sm_start_at.exists(c);
      vif.sm_abort = sm_abort_at.exists(c);
      cur_sm_start = vif.sm_start && !sm_start_prev;
      sm_start_prev = vif.sm_start;
      if (cur_sm_start) begin
        sm_request request = new();
        request.r = c;
        sm_waiting.push_back(request);
      end
      cur_sm_abort = vif.sm_abort && !sm_abort_prev;
      sm_abort_prev = vif.sm_abort;

      // Predict a chained start after this cycle's APB decision, because an ALGO or repair
      // write decided in R + 1 is part of the session while a staging write there is not
      if (chain_now) begin
        bit [31:0] decided[3] = '{session_cfg, background, pause_cycles};
        {session_cfg, background, pause_cycles} = {staged_cfg[0], staged_cfg[1], staged_cfg[2]};
        chained = predict(chain_r, chain_from_sm, chain_abort_q);
        {session_cfg, background, pause_cycles} = {decided[0], decided[1], decided[2]};
        chained.pop_replay = chain_pop_replay;
        chain_r = -1;
        arbitrate(c);
      end

      update_repair(c);
      pend_apb_start = cur_apb_start;
      pend_apb_abort = cur_apb_abort;
      pend_sm_start = cur_sm_start;
      pend_sm_abort = cur_sm_abort;
      {cur_apb_start, cur_apb_abort, cur_sm_start, cur_sm_abort} = 0;
    endfunction

    // Drive both resets first and let the outputs settle before the rest of the cycle
    task run();
      @(negedge vif.clk);
      forever begin
        vif.rst_n = !reset_at.exists(vif.cycle);
        vif.repair_rst_n = !repair_reset_at.exists(vif.cycle);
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

    function void repair_reset_pulse(longint from_cycle, int cycles);
      for (int n = 0; n < cycles; n++) repair_reset_at[from_cycle+longint'(n)] = 1;
    endfunction

    function string source_name(bit from_sm);
      if (from_sm) return "sm_start";
      return "APB";
    endfunction

    // Hand the registers to the model and predict a start requested in cycle r
    function session_rec predict(longint r, bit from_sm, longint abort_q = -1);
      session_rec s = new();
      s.r = r;
      s.from_sm = from_sm;
      s.abort_q = abort_q;
      mbm_set_cfg(int'(session_cfg), int'(background), int'(pause_cycles));
      for (int e = 0; e < 16; e++) mbm_set_algo(e, int'(algo[e]));
      for (int m = 0; m < build.num_mems; m++) begin
        bit [31:0] words[3] = repair_reg[m];

        // Take a repair write decided in this cycle, R + 1 of a chained start
        if (repair_write_pending && repair_write_mem == m) begin
          words[repair_write_slot] = repair_write_value;
          s.mirror_repair = 1;
        end
        mbm_set_repair(m, int'(words[0]), int'(words[1]), int'(words[2]));
      end
      s.cfg_error = 32'(mbm_predict(r, int'(from_sm), abort_q));
      s.b = mbm_begin_cycle();
      s.e = mbm_end_cycle();
      s.aborted = mbm_aborted() != 0;
      s.analysis = session_cfg[CFG_ANALYSIS];
      pass_first.delete();
      pass_last_slot.delete();
      pass_slots.delete();
      pass_kind.delete();
      pass_round.delete();
      pass_mems.delete();
      for (int i = 0; i < mbm_pass_count(); i++) begin
        longint first;
        longint first_slot;
        longint last_slot;
        longint slots;
        int mems;
        int kind;
        int round;
        void'(mbm_pass_info(i, first, first_slot, last_slot, slots, mems, kind, round));
        pass_first.push_back(first);
        pass_last_slot.push_back(last_slot);
        pass_slots.push_back(slots);
        pass_kind.push_back(kind);
        pass_round.push_back(round);
        pass_mems.push_back(mems);
      end
      if (mbm_model_errors() != 0) fail($sformatf("model error: %s", mbm_error_text()));
      note($sformatf("predicted start R=%0d from %s: cfg_error %0h, B=%0d, end %0d, %0d passes, abort %0d",
                     r, source_name(from_sm), s.cfg_error, s.b, s.e, mbm_pass_count(), s.aborted));
      pending = s;
      return s;
    endfunction
  endclass

  `include "rlb_mbist_tb_tests.svh"
endpackage
// verilator lint_on UNUSEDSIGNAL
