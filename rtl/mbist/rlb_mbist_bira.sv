// Repair analysis of one memory

module rlb_mbist_bira
  import rlb_mbist_pkg::*;
#(
    parameter int MEM_INDEX,
    parameter int NUM_MEMS,
    parameter int ROWS,
    parameter int DATA_WIDTH,
    parameter int SPARE_ROWS,
    parameter int SPARE_IOS
) (
    input logic clk,
    input logic rst_n,
    rlb_mbist_bira_if.bira bira,
    rlb_mbist_mem_if.bira mem
);

  localparam int NUM_ANALYZERS = num_analyzers(SPARE_ROWS, SPARE_IOS);
  localparam int CHOICES = SPARE_ROWS + SPARE_IOS;
  localparam int MAX_CHOICES = 2 * MAX_SPARES;
  localparam int ROW_BITS = row_bits(ROWS);
  localparam int IO_BITS = index_bits(DATA_WIDTH);
  localparam int SEARCH_WIDTH = 1 << IO_BITS;
  localparam int USED_WIDTH = 3;
  localparam int USED_VALUES = 1 << USED_WIDTH;
  localparam int ANALYZER_WIDTH = index_bits(NUM_ANALYZERS);
  localparam int TOURNAMENT_WIDTH = 1 << ANALYZER_WIDTH;
  localparam logic [MAX_SPARES-1:0] ROW_SLOTS = MAX_SPARES'((1 << SPARE_ROWS) - 1);
  localparam logic [MAX_SPARES-1:0] IO_SLOTS = MAX_SPARES'((1 << SPARE_IOS) - 1);

  typedef logic [USED_WIDTH-1:0] used_t;
  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [IO_BITS-1:0] io_t;
  typedef logic [SEARCH_WIDTH-1:0] word_t;
  typedef logic [USED_WIDTH:0] rank_t;

  // First two set bits of a word and how many there are, up to three
  typedef struct packed {
    logic any;
    logic two;
    logic three;
    io_t  first;
    io_t  second;
  } search_t;

  // Build checks
  if (MEM_INDEX < 0 || MEM_INDEX >= NUM_MEMS) begin : g_bad_index
    $error("MEM_INDEX out of range");
  end
  if (SPARE_ROWS < 0 || SPARE_ROWS > MAX_SPARES || SPARE_IOS < 0 || SPARE_IOS > MAX_SPARES)
  begin : g_bad_spares
    $error("SPARE_ROWS and SPARE_IOS must be 0 to 2");
  end
  if (DATA_WIDTH < MIN_DATA_WIDTH || DATA_WIDTH > MAX_DATA_WIDTH) begin : g_bad_width
    $error("DATA_WIDTH out of range");
  end

  // Choice kinds of an ordering, bit p set when choice p is an IO
  // Orderings are counted in ascending binary value with the first choice as the most
  // significant bit, which is the lexicographic order with a row choice first.
  function automatic logic [MAX_CHOICES-1:0] ordering(input int index);
    logic [MAX_CHOICES-1:0] kinds;
    int found;
    kinds = '0;
    found = 0;
    for (int value = 0; value < (1 << CHOICES); value++) begin
      if ($countones(value) == SPARE_IOS) begin
        if (found == index) begin
          for (int p = 0; p < CHOICES; p++) kinds[p] = value[CHOICES-1-p];
        end
        found++;
      end
    end
    return kinds;
  endfunction

  // Position of the k-th choice of one kind in an ordering
  function automatic int choice_position(input logic [MAX_CHOICES-1:0] kinds, input logic io,
                                         input int k);
    int seen;
    int position;
    seen = 0;
    position = MAX_CHOICES;
    for (int p = 0; p < CHOICES; p++) begin
      if (kinds[p] == io) begin
        if (seen == k) position = p;
        seen++;
      end
    end
    return position;
  endfunction

  // Choices an ordering can make before it passes a limit
  function automatic used_t usable_choices(input logic [MAX_CHOICES-1:0] kinds, input int row_limit,
                                           input int io_limit);
    int   rows;
    int   ios;
    int   length;
    logic stopped;
    rows = 0;
    ios = 0;
    length = 0;
    stopped = 1'b0;
    for (int p = 0; p < CHOICES; p++) begin
      if (kinds[p]) begin
        if (ios >= io_limit) stopped = 1'b1;
        ios++;
      end else begin
        if (rows >= row_limit) stopped = 1'b1;
        rows++;
      end
      if (!stopped) length++;
    end
    return used_t'(length);
  endfunction

  // Find the first two set bits with a balanced tree
  function automatic search_t search(input word_t bits);
    search_t node [2*SEARCH_WIDTH];
    search_t low;
    search_t high;
    node[0] = '0;
    for (int b = 0; b < SEARCH_WIDTH; b++) begin
      node[SEARCH_WIDTH+b] = '{
          any: bits[b],
          two: 1'b0,
          three: 1'b0,
          first: io_t'(b),
          second: io_t'(b)
      };
    end
    for (int n = SEARCH_WIDTH - 1; n >= 1; n--) begin
      low = node[2*n];
      high = node[2*n+1];
      node[n].any = low.any || high.any;
      node[n].two = low.two || high.two || (low.any && high.any);
      node[n].three = low.three || high.three || (low.two && high.any) || (low.any && high.two);
      node[n].first = low.any ? low.first : high.first;
      node[n].second = low.two ? low.second : (low.any ? high.first : high.second);
    end
    return node[1];
  endfunction

  // Only the row and the mask of an event are analyzed
  /* verilator lint_off UNUSEDSIGNAL */
  fail_event_t event_in;
  /* verilator lint_on UNUSEDSIGNAL */
  logic event_valid;
  row_t event_row;
  word_t event_mask;
  logic [1:0] row_limit;
  logic [1:0] io_limit;

  // Analyzer state
  used_t used[NUM_ANALYZERS];
  used_t length[NUM_ANALYZERS];
  logic [NUM_ANALYZERS-1:0] live;
  row_t alloc_row[NUM_ANALYZERS][MAX_SPARES];
  io_t alloc_io[NUM_ANALYZERS][MAX_SPARES];
  logic [MAX_SPARES-1:0] row_valid[NUM_ANALYZERS];
  logic [MAX_SPARES-1:0] io_valid[NUM_ANALYZERS];
  logic seen;
  logic [MAX_SPARES-1:0] good_rows;
  logic [MAX_SPARES-1:0] good_ios;

  // Selection stage
  logic found_next;
  logic [ANALYZER_WIDTH-1:0] best;
  repair_t solution_next;
  logic fail_seen_q;
  logic found_q;
  repair_t solution_q;

  // Take this memory's fail event
  assign event_in = mem.fail;
  assign event_valid = event_in.valid && bira.analyze[MEM_INDEX];
  assign event_row = event_in.row[ROW_BITS-1:0];
  assign event_mask = word_t'(event_in.mask[DATA_WIDTH-1:0]);

  // Count the good spares
  assign row_limit = 2'($countones(bira.good_rows[MEM_INDEX] & ROW_SLOTS));
  assign io_limit = 2'($countones(bira.good_ios[MEM_INDEX] & IO_SLOTS));

  // Analyzers, one per ordering
  for (genvar a = 0; a < NUM_ANALYZERS; a++) begin : g_analyzer
    localparam logic [MAX_CHOICES-1:0] KINDS = ordering(a);
    localparam logic [USED_VALUES-1:0] IO_CHOICE = USED_VALUES'(KINDS);

    logic hit;
    word_t io_mask;
    search_t bits;
    logic first_io;
    logic second_io;
    used_t need;
    used_t used_next;
    logic fails_now;

    // Mark the allocated spares
    for (genvar k = 0; k < MAX_SPARES; k++) begin : g_slot
      localparam int ROW_POSITION = choice_position(KINDS, 1'b0, k);
      localparam int IO_POSITION = choice_position(KINDS, 1'b1, k);
      assign row_valid[a][k] = int'(used[a]) > ROW_POSITION;
      assign io_valid[a][k]  = int'(used[a]) > IO_POSITION;
    end

    // Skip a word on an allocated row and clear the allocated IOs
    always_comb begin
      hit = 1'b0;
      io_mask = '0;
      for (int k = 0; k < MAX_SPARES; k++) begin
        if (row_valid[a][k] && alloc_row[a][k] == event_row) hit = 1'b1;
        if (io_valid[a][k]) io_mask[alloc_io[a][k]] = 1'b1;
      end
    end

    assign bits = search(event_mask & ~io_mask);

    // Count the choices that the word takes
    assign first_io = IO_CHOICE[used[a]];
    assign second_io = IO_CHOICE[used[a]+1'b1];

    always_comb begin
      if (hit || !bits.any) need = 3'd0;
      else if (!first_io || !bits.two) need = 3'd1;
      else if (!second_io || !bits.three) need = 3'd2;
      else need = 3'd3;
    end

    assign used_next = used[a] + need;
    assign fails_now = used_next > length[a];

    // Step the analyzer
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        used[a]   <= '0;
        length[a] <= used_t'(CHOICES);
        live[a]   <= 1'b1;
      end else if (bira.clear[MEM_INDEX]) begin
        used[a]   <= '0;
        length[a] <= usable_choices(KINDS, int'(row_limit), int'(io_limit));
        live[a]   <= 1'b1;
      end else if (event_valid && live[a]) begin
        used[a] <= used_next;
        if (fails_now) live[a] <= 1'b0;
      end
    end

    // Allocate at the positions that the word passes
    // Slots are written without waiting for the limit compare, because a failed
    // analyzer's slots are never read.
    for (genvar k = 0; k < MAX_SPARES; k++) begin : g_alloc
      localparam int ROW_POSITION = choice_position(KINDS, 1'b0, k);
      localparam int IO_POSITION = choice_position(KINDS, 1'b1, k);
      always_ff @(posedge clk) begin
        if (event_valid && live[a]) begin
          if (int'(used[a]) <= ROW_POSITION && int'(used_next) > ROW_POSITION) begin
            alloc_row[a][k] <= event_row;
          end
          if (int'(used[a]) == IO_POSITION && need != 3'd0) begin
            alloc_io[a][k] <= bits.first;
          end
          if (int'(used[a]) + 1 == IO_POSITION && int'(need) > 1) begin
            alloc_io[a][k] <= bits.second;
          end
        end
      end
    end
  end

  // Note fail events and latch the good spares
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b0;
      good_rows <= ROW_SLOTS;
      good_ios <= IO_SLOTS;
    end else if (bira.clear[MEM_INDEX]) begin
      seen <= 1'b0;
      good_rows <= bira.good_rows[MEM_INDEX] & ROW_SLOTS;
      good_ios <= bira.good_ios[MEM_INDEX] & IO_SLOTS;
    end else if (event_valid) begin
      seen <= 1'b1;
    end
  end

  // Pick the live analyzer with the fewest spares in a tournament tree
  // A failed analyzer ranks behind every live one, and the lower index wins a tie.
  always_comb begin
    rank_t rank[2*TOURNAMENT_WIDTH];
    logic [ANALYZER_WIDTH-1:0] winner[2*TOURNAMENT_WIDTH];
    rank[0]   = '1;
    winner[0] = '0;
    for (int a = 0; a < TOURNAMENT_WIDTH; a++) begin
      rank[TOURNAMENT_WIDTH+a]   = (a < NUM_ANALYZERS) ? {!live[a], used[a]} : '1;
      winner[TOURNAMENT_WIDTH+a] = ANALYZER_WIDTH'(a);
    end
    for (int n = TOURNAMENT_WIDTH - 1; n >= 1; n--) begin
      if (rank[2*n+1] < rank[2*n]) begin
        rank[n]   = rank[2*n+1];
        winner[n] = winner[2*n+1];
      end else begin
        rank[n]   = rank[2*n];
        winner[n] = winner[2*n];
      end
    end
    found_next = !rank[1][USED_WIDTH];
    best = winner[1];
  end

  // Map its spares onto the good slots in order
  always_comb begin
    int row_rank;
    int io_rank;
    solution_next = '0;
    row_rank = 0;
    io_rank = 0;
    for (int s = 0; s < MAX_SPARES; s++) begin
      if (good_rows[s]) begin
        if (found_next && row_valid[best][row_rank]) begin
          solution_next.row_en[s]   = 1'b1;
          solution_next.row_addr[s] = MAX_ROW_WIDTH'(alloc_row[best][row_rank]);
        end
        row_rank++;
      end
      if (good_ios[s]) begin
        if (found_next && io_valid[best][io_rank]) begin
          solution_next.io_en[s] = 1'b1;
          solution_next.io_index[s] = MAX_IO_WIDTH'(alloc_io[best][io_rank]);
        end
        io_rank++;
      end
    end
  end

  // Register the results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_seen_q <= 1'b0;
      found_q <= 1'b1;
      solution_q <= '0;
    end else if (bira.clear[MEM_INDEX]) begin
      fail_seen_q <= 1'b0;
      found_q <= 1'b1;
      solution_q <= '0;
    end else begin
      fail_seen_q <= seen;
      found_q <= found_next;
      solution_q <= solution_next;
    end
  end

  assign mem.fail_seen = fail_seen_q;
  assign mem.found = found_q;
  assign mem.solution = solution_q;

endmodule
