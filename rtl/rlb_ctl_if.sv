// Session sequencing from the session controller to the datapath units

interface rlb_ctl_if #(
    parameter int SEED_ENTRIES = 16
);
  localparam int SEED_INDEX_WIDTH = (SEED_ENTRIES > 1) ? $clog2(SEED_ENTRIES) : 1;

  // Session boundaries
  logic start;
  logic clear;

  // Shift phases
  logic shift_go;
  logic unload_en;
  logic capture_arm;
  logic shift_ready;

  // Pattern generator
  logic seed_load;
  logic [SEED_INDEX_WIDTH-1:0] seed_index;
  logic pattern_step;
  logic zero_guard;

  // Deterministic mode: first shift step after the sync event
  logic sync_ready;

  // Deterministic-mode warm-up lead
  logic [rlb_pkg::WARMUP_LEAD_WIDTH-1:0] warmup_lead;

  modport session(
      output start,
      output clear,
      output shift_go,
      output unload_en,
      output capture_arm,
      output seed_load,
      output seed_index,
      output pattern_step,
      output warmup_lead,
      input shift_ready,
      input zero_guard,
      input sync_ready
  );

  modport chain(input start, input clear, input shift_go, input unload_en);

  modport capture(input start, input clear, input capture_arm, output shift_ready);

  modport pattern(
      input start,
      input clear,
      input capture_arm,
      input seed_load,
      input seed_index,
      input pattern_step,
      input warmup_lead,
      output zero_guard,
      output sync_ready
  );

  modport response(input start, input clear, input pattern_step);
endinterface
