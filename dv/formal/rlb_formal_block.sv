// Whole-block proof harness

module rlb_formal_block #(
    parameter int NUM_CHAINS = 16,
    parameter int MAX_CHAIN_LENGTH = 4,
    parameter int NUM_CHANNELS = 1,
    parameter int NUM_DOMAINS = 2,
    parameter int MASK_ENTRIES = 1,
    parameter bit PROVE_ABORT = 1'b1,
    parameter bit PROVE_MASK = 1'b0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [            15:0] paddr,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [            31:0] pwdata,
    input logic [             3:0] pstrb,
    input logic [             2:0] pprot,
    input logic                    sm_start,
    input logic                    sm_abort,
    input logic [NUM_CHANNELS-1:0] chan_in,
    input logic [  NUM_CHAINS-1:0] chain_so
);

  logic [            31:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic [NUM_CHANNELS-1:0] chan_out;
  logic [  NUM_CHAINS-1:0] chain_si;
  logic [ NUM_DOMAINS-1:0] scan_en;
  logic [ NUM_DOMAINS-1:0] cut_clk_en;
  logic                    bist_active;
  logic                    done;
  logic                    pass;
  logic                    fail;
  logic                    irq;

  rlb_top #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LENGTH(MAX_CHAIN_LENGTH),
      .LONGEST_CHAIN(1),
      .NUM_CHANNELS(NUM_CHANNELS),
      .PRPG_WIDTH(16),
      .DECOMP_WIDTH(16),
      .MISR_WIDTH(16),
      .NUM_DOMAINS(NUM_DOMAINS),
      .NUM_GROUPS(1),
      .SEED_ENTRIES(1),
      .MASK_ENTRIES(MASK_ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .sm_start(sm_start),
      .sm_abort(sm_abort),
      .chan_in(chan_in),
      .chan_out(chan_out),
      .chain_si(chain_si),
      .chain_so(chain_so),
      .scan_en(scan_en),
      .cut_clk_en(cut_clk_en),
      .bist_active(bist_active),
      .done(done),
      .pass(pass),
      .fail(fail),
      .irq(irq)
  );

  // Reset in the first cycle only
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb assume (rst_n == initialized);

  // Drive the APB port by the protocol
  rlb_formal_apb_master u_master (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pready(pready),
      .paddr(paddr),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb)
  );

  // Abort to idle
  if (PROVE_ABORT) begin : g_abort
    // Find the aborts that act, in their arbitration cycle Q + 1
    logic sm_start_q;
    logic sm_start_prev;
    logic sm_start_edge;
    logic sm_abort_q;
    logic sm_abort_prev;
    logic abort_acted;
    logic abort_cleared;
    logic quiet;
    logic settled;
    logic [1:0] win_delay;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sm_start_q <= 1'b0;
        sm_start_prev <= 1'b0;
        sm_abort_q <= 1'b0;
        sm_abort_prev <= 1'b0;
      end else begin
        sm_start_q <= sm_start;
        sm_start_prev <= sm_start_q;
        sm_abort_q <= sm_abort;
        sm_abort_prev <= sm_abort_q;
      end
    end

    assign sm_start_edge = sm_start_q && !sm_start_prev;

    assign abort_acted = ((sm_abort_q && !sm_abort_prev) || dut.stat_bus.apb_abort) &&
        dut.stat_bus.busy;

    // Follow the claim of the safety manager: a session started by sm_start, or one that
    // missed an sm_start, the one that loses to the acting abort included
    logic claim;
    logic claimed;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        claim <= 1'b0;
      end else if (dut.cfg_bus.shadow_load) begin
        claim <= sm_start_edge;
      end else if (sm_start_edge && dut.stat_bus.busy) begin
        claim <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        claimed <= 1'b0;
      end else if (abort_acted) begin
        claimed <= claim || sm_start_edge;
      end
    end

    // Hold quiet from Q + 3 until a later start reaches its ctl.start cycle
    // settled also ends at the winning start, because the units leave idle from then on.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        abort_cleared <= 1'b0;
        quiet <= 1'b0;
        settled <= 1'b0;
        win_delay <= '0;
      end else begin
        abort_cleared <= abort_acted;
        win_delay <= {win_delay[0], dut.cfg_bus.shadow_load};
        quiet <= abort_cleared || (quiet && !win_delay[1]);
        settled <= (abort_cleared || settled) && !dut.cfg_bus.shadow_load;
      end
    end

    always_comb begin
      if (initialized && rst_n) begin
        // Cycle Q + 2: busy falls and the abort shows
        abort_status :
        assert (!abort_cleared || (!dut.stat_bus.busy && dut.stat_bus.flags.aborted &&
                                   dut.ctl_bus.clear));

        // From Q + 2 until the next winning start: done and fail with a claim, else no result
        abort_result :
        assert (!(abort_cleared || settled) || (done == claimed && fail == claimed && !pass));

        // From Q + 3: the ports and every unit interface at idle
        ports_idle :
        assert (!quiet || (!bist_active && scan_en == '0 && cut_clk_en == '0 && chan_out == '0));
        session_strobes_idle :
        assert (!quiet || (!dut.ctl_bus.shift_go && !dut.ctl_bus.unload_en &&
                           !dut.ctl_bus.capture_arm && !dut.ctl_bus.pattern_step &&
                           !dut.stat_bus.snapshot));
        datapath_strobes_idle :
        assert (!quiet || (!dut.scan_bus.shift_adv && !dut.scan_bus.first_adv &&
                           !dut.scan_bus.last_adv && !dut.scan_bus.so_valid &&
                           !dut.comp_bus.valid && !dut.ctl_bus.shift_ready &&
                           !dut.ctl_bus.sync_ready && !dut.ctl_bus.zero_guard));

        // Session state of every unit until the next winning start
        // The idle state of each unit's state register encodes as zero.
        units_idle :
        assert (!settled || (dut.u_session_ctrl.state_q == '0 && !dut.u_session_ctrl.phase_active_q &&
                             dut.u_session_ctrl.tail_q == '0 &&
                             dut.u_session_ctrl.snapshot_q == '0 &&
                             dut.u_capture_seq.state == '0 && !dut.u_chain_if.more_pulses &&
                             !dut.u_chain_if.unload_phase && !dut.u_pattern_gen.sync_wait &&
                             !dut.u_pattern_gen.train_on && !dut.u_pattern_gen.seed_pending &&
                             dut.u_compactor.valid_q == '0 &&
                             dut.u_compactor.active_mask_q == '0));
      end
    end
  end

  // Mask-table port
  if (PROVE_MASK) begin : g_mask
    // Register bounds of the interface specification
    localparam int MASK_WAIT_LIMIT = 8;
    localparam int REGISTER_WAIT = 1;
    // Wait states of a mask access by the design contract, with a session read in the way
    localparam int MASK_WAIT_DESIGN = 5;

    localparam logic [1:0] MASK_REGION = 2'b01;
    localparam int ENTRY_INDEX_WIDTH = $clog2(MASK_ENTRIES);

    typedef logic [NUM_CHAINS-1:0] entry_t;
    typedef logic [3:0] wait_count_t;
    typedef logic [1:0] write_count_t;

    // Decode the access from the address
    logic mask_hit;
    logic access_cycle;
    logic completion;
    logic [ENTRY_INDEX_WIDTH-1:0] entry;

    assign mask_hit = paddr[15:14] == MASK_REGION && paddr[7:2] == '0 &&
        int'(paddr[13:8]) < MASK_ENTRIES;
    assign entry = paddr[8+:ENTRY_INDEX_WIDTH];
    assign access_cycle = psel && penable;
    assign completion = access_cycle && pready;

    // Watch the table RAM port
    logic ram_write;
    logic session_read;

    assign ram_write = dut.u_compactor.u_mask_table.request && dut.u_compactor.u_mask_table.write;
    assign session_read = dut.ctl_bus.pattern_step && dut.cfg_bus.cfg.mask_en && !dut.ctl_bus.clear;

    // Count wait states and RAM writes of the access in flight
    wait_count_t  wait_count;
    write_count_t write_count;

    always_ff @(posedge clk) begin
      if (!rst_n || !access_cycle || pready) begin
        wait_count <= '0;
      end else if (wait_count != '1) begin
        wait_count <= wait_count + wait_count_t'(1);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || completion) begin
        write_count <= '0;
      end else if (ram_write && write_count != '1) begin
        write_count <= write_count + write_count_t'(1);
      end
    end

    // Keep a copy of the bits written by accepted writes
    // The table is not reset, so only bits written since reset are compared.
    entry_t expected[MASK_ENTRIES];
    entry_t written [MASK_ENTRIES];
    entry_t strobed;

    always_comb begin
      for (int chain = 0; chain < NUM_CHAINS; chain++) begin
        strobed[chain] = pstrb[chain/8];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int index = 0; index < MASK_ENTRIES; index++) begin
          written[index] <= '0;
        end
      end else if (completion && mask_hit && pwrite && !pslverr) begin
        written[entry]  <= written[entry] | strobed;
        expected[entry] <= (expected[entry] & ~strobed) | (entry_t'(pwdata) & strobed);
      end
    end

    // The session reads only where it is free to, and the access it passes over waits
    always_comb begin
      if (initialized && rst_n) begin
        mask_wait_bound :
        assert (!(access_cycle && mask_hit) || wait_count <= wait_count_t'(MASK_WAIT_LIMIT));
        mask_wait_design :
        assert (!(access_cycle && mask_hit) || wait_count <= wait_count_t'(MASK_WAIT_DESIGN));
        register_wait_bound :
        assert (!(access_cycle && !mask_hit) || wait_count <= wait_count_t'(REGISTER_WAIT));

        write_once :
        assert (!completion || write_count + write_count_t'(ram_write) ==
                write_count_t'(mask_hit && pwrite && !pslverr));
        write_inside_access : assert (!ram_write || (access_cycle && mask_hit && pwrite));
        read_back :
        assert (!(completion && mask_hit && !pwrite && !pslverr) ||
                (prdata[31:NUM_CHAINS] == '0 &&
                 (entry_t'(prdata) & written[entry]) == (expected[entry] & written[entry])));

        session_read_owns_port :
        assert (!session_read || (dut.u_compactor.u_mask_table.request &&
                                  !dut.u_compactor.u_mask_table.write &&
                                  dut.u_compactor.u_mask_table.address ==
                                  dut.u_compactor.select_entry_q[ENTRY_INDEX_WIDTH-1:0]));
      end
    end
  end

endmodule
