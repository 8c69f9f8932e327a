// Equalizer specification, Input order and output timing: exponent beats are at least 32 cycles
// apart, and nothing arrives while init_busy is high. The equalizer checker asserts both
// (a_exp_spacing and a_quiet_in_clear).
import blx_pkg::*;
import blx_eq_pkg::*;

localparam int AGE_MAX = 63;

// Cycles since the last exponent beat, 0 in the cycle after it
logic [5:0] beat_age;
logic [5:0] beat_age_next;

always_comb begin
  if (!rst_n) beat_age_next = 6'(AGE_MAX);
  else if (fft_exp_valid) beat_age_next = '0;
  else if (beat_age == 6'(AGE_MAX)) beat_age_next = beat_age;
  else beat_age_next = beat_age + 1'b1;
end

always_ff @(posedge clk) beat_age <= beat_age_next;

always_comb begin
  if (!rst_n || init_clear_valid) assume (!fft_exp_valid);
  if (fft_exp_valid) assume (beat_age >= 6'd31);
end

// The beat's position in the prep pipeline
function automatic logic [EQ_PREP_PIPE_W-1:0] pipe_of(input logic [5:0] age);
  return (age < 6'(EQ_PREP_PIPE_W)) ? EQ_PREP_PIPE_W'(1) << age : '0;
endfunction

always_comb begin
  if (rst_n) assume (q_valid_pipe == pipe_of(beat_age));
  assert (gold_d_valid_pipe == pipe_of(beat_age_next));
end

// The original copy loads the carried length at age 2 and the mutant at age 3, both from
// state_e3, which only loads at age 1. A reset between the two loads leaves them apart until
// the next beat's age 3, and no state write reads them before that.
logic carried_loose;
logic carried_loose_next;

function automatic logic [EQ_CARRIED_W-1:0] carried_of(input logic [EQ_NOISE_W-1:0] noise);
  return EQ_CARRIED_W'(7'd64 - eq_leading_zeros(64'(noise)));
endfunction

always_comb begin
  carried_loose_next = carried_loose;
  if (beat_age == 6'd3) carried_loose_next = 1'b0;
  if (!rst_n) carried_loose_next = 1'b1;
end

always_ff @(posedge clk) carried_loose <= carried_loose_next;

// Apart copies are only allowed from a reset up to the next age 3
function automatic logic loose_at(input logic loose, input logic [5:0] age);
  return loose && (age == 6'(AGE_MAX) || age <= 6'd3);
endfunction

always_comb begin
  if (rst_n && beat_age == 6'd3) assume (gold_q_u_noise_carried_e4 == carried_of(q_state_e3_noise));
  else if (!loose_at(carried_loose, beat_age)) assume (gold_q_u_noise_carried_e4 == gate_q_u_noise_carried_e4);
  if (rst_n && beat_age_next == 6'd3) assert (gold_d_u_noise_carried_e4 == carried_of(gold_d_state_e3_noise));
  else if (!loose_at(carried_loose_next, beat_age_next)) assert (gold_d_u_noise_carried_e4 == gate_d_u_noise_carried_e4);
end
