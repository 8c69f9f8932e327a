// Burst judgement of each antenna symbol against its stream's stored noise estimate, and while
// that estimate rests on one symbol also against the estimate that its restart replaced. An over
// symbol is a burst while the stream's run of bursts is short of the limit, and a new noise level
// once the run is full. In the diversity build antenna A's verdict is held, and the job is a burst
// when either antenna's symbol is. A blind job has a stream with no clean symbol of the hop yet.
module blx_eq_burst
  import blx_pkg::*;
  import blx_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                     prep_burst_valid,
    input logic                     prep_burst_enable,
    input logic [ERASE_SHIFT_W-1:0] prep_burst_shift,
    input logic                     prep_burst_antenna,
    input logic                     prep_burst_first,
    input logic                     prep_burst_seeded,
    input logic [   EQ_NOISE_W-1:0] prep_burst_noise,
    input logic [   EQ_COUNT_W-1:0] prep_burst_count,
    input logic [     EQ_RUN_W-1:0] prep_burst_run,
    input logic [ EQ_CARRIED_W-1:0] prep_burst_carried,

    input logic                  cap_burst_valid,
    input logic [EQ_NOISE_W-1:0] cap_burst_null,

    output logic burst_prep_valid,
    output logic burst_prep_stream,
    output logic burst_prep_level,
    output logic burst_prep_job,
    output logic burst_prep_blind
);

  // Stored state: floored estimate and whether the symbol is judged at all
  logic                     judge_j1;
  logic                     run_full_j1;
  logic [   EQ_NOISE_W-1:0] floor_j1;
  logic [ERASE_SHIFT_W-1:0] shift_j1;
  logic                     antenna_j1;
  logic                     blind_j1;

  always_ff @(posedge clk) begin
    if (prep_burst_valid) begin
      judge_j1 <= prep_burst_enable && (prep_burst_count != '0);
      run_full_j1 <= prep_burst_run == EQ_RUN_W'(EQ_BURST_RUN);
      floor_j1 <= (prep_burst_noise < EQ_NOISE_W'(EQ_NOISE_FLOOR)) ? EQ_NOISE_W'(EQ_NOISE_FLOOR) :
          prep_burst_noise;
      shift_j1 <= prep_burst_shift;
      antenna_j1 <= prep_burst_antenna;
      blind_j1 <= prep_burst_enable && !prep_burst_first && !prep_burst_seeded;
    end
  end

  // Carried estimate as a mask of the null power bits below it. The estimate is taken as all ones
  // of its bit length, so a symbol passes it when any null power bit at or above the bit length
  // plus the burst shift is set. No bit is masked once the estimate rests on two symbols.
  localparam int MASK_LENGTH_W = EQ_CARRIED_W + 1;

  logic                     one_symbol;
  logic [MASK_LENGTH_W-1:0] mask_length;
  logic [   EQ_NOISE_W-1:0] carried_mask_j1;

  assign one_symbol  = prep_burst_count == EQ_COUNT_W'(1);
  assign mask_length = MASK_LENGTH_W'(prep_burst_carried) + MASK_LENGTH_W'(prep_burst_shift);

  always_ff @(posedge clk) begin
    if (prep_burst_valid) begin
      for (int i = 0; i < EQ_NOISE_W; i++) begin
        carried_mask_j1[i] <= one_symbol && (MASK_LENGTH_W'(i) < mask_length);
      end
    end
  end

  // Null power of the symbol, shifted down, and its bits above the carried estimate
  logic                  valid_j2;
  logic [EQ_NOISE_W-1:0] null_j2;
  logic                  past_carried_j2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_j2 <= 1'b0;
    else valid_j2 <= cap_burst_valid;
  end

  always_ff @(posedge clk) begin
    if (cap_burst_valid) begin
      null_j2 <= cap_burst_null >> shift_j1;
      past_carried_j2 <= |(cap_burst_null & ~carried_mask_j1);
    end
  end

  // Verdicts of the stream and the job
  logic over;
  logic verdict;
  logic held_a;
  logic held_blind_a;

  assign over    = judge_j1 && (null_j2 > floor_j1) && past_carried_j2;
  assign verdict = over && !run_full_j1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) burst_prep_valid <= 1'b0;
    else burst_prep_valid <= valid_j2;
  end

  always_ff @(posedge clk) begin
    if (valid_j2) begin
      burst_prep_stream <= verdict;
      burst_prep_level  <= over && run_full_j1;
      burst_prep_job    <= verdict || (antenna_j1 && held_a);
      burst_prep_blind  <= blind_j1 || (antenna_j1 && held_blind_a);
      if (!antenna_j1) begin
        held_a       <= verdict;
        held_blind_a <= blind_j1;
      end
    end
  end

endmodule
