// Engine budget of the enable and arm checks
//
// Block rates are integers in units of 491.52 MHz / 11,289,600, which is a
// multiple of every M x cps x L that the old, new and junction rates of a
// switch can have, so every sum is exact. The largest of the three rates is
// formed for the stream of the current access only, and a stream keeps the
// value of its accepted arm, with which it counts while its switch is armed.
// Any other running stream counts with its own rate.
`include "bby_assert.svh"

module bby_csr_budget
  import bby_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  stream_cfg_t [NUM_STREAMS-1:0] stream_cfg_i,
    input  switch_cfg_t [NUM_STREAMS-1:0] pending_i,
    input  logic        [NUM_STREAMS-1:0] running_i,
    input  logic        [NUM_STREAMS-1:0] counted_i,
    input  stream_t                       stream_i,
    input  logic        [NUM_STREAMS-1:0] capture_i,
    output logic        [NUM_STREAMS-1:0] enable_ok_o,
    output logic                          arm_ok_o
);

  localparam int unsigned RATE_BUDGET = 11_289_600;
  localparam int unsigned BASE_W = 22;
  localparam int unsigned WEIGHT_W = BASE_W + RATIO_W;
  localparam int unsigned SUM_W = WEIGHT_W + $clog2(NUM_STREAMS) + 2;
  localparam int unsigned CPS_SHIFT_MIN = 2;
  localparam logic [SUM_W-1:0] MINUS_BUDGET = SUM_W'(0) - SUM_W'(RATE_BUDGET);

  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [SUM_W-1:0] sum_t;

  typedef struct packed {
    sum_t sum;
    sum_t carry;
  } csa_t;

  function automatic csa_t compress(sum_t a, sum_t b, sum_t c);
    csa_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // 11,289,600 / (4 x M_old x L_new), entry (M_old - 1) * 8 + (L_new - 1)
  function automatic logic [RATIO_MAX*RATIO_MAX-1:0][BASE_W-1:0] junction_table();
    logic [RATIO_MAX*RATIO_MAX-1:0][BASE_W-1:0] table_values;
    for (int unsigned m = 1; m <= RATIO_MAX; m++) begin
      for (int unsigned l = 1; l <= RATIO_MAX; l++) begin
        table_values[(m-1)*RATIO_MAX+(l-1)] = BASE_W'(RATE_BUDGET / (4 * m * l));
      end
    end
    return table_values;
  endfunction

  // Every table entry must still divide by the largest rate shift
  function automatic logic junction_table_exact();
    logic exact;
    exact = 1'b1;
    for (int unsigned m = 1; m <= RATIO_MAX; m++) begin
      for (int unsigned l = 1; l <= RATIO_MAX; l++) begin
        exact &= (RATE_BUDGET % (16 * m * l)) == 0;
      end
    end
    return exact;
  endfunction

  localparam logic [RATIO_MAX*RATIO_MAX-1:0][BASE_W-1:0] JUNCTION_BASE = junction_table();

  function automatic logic ratio_in_range(ratio_t value);
    return (value != '0) && (value <= ratio_t'(RATIO_MAX));
  endfunction

  // 11,289,600 / (cps x M)
  function automatic weight_t block_weight(rate_e rate, ratio_t decim);
    weight_t base;
    weight_t weight;
    case (decim)
      4'd1: base = weight_t'(2_822_400);
      4'd2: base = weight_t'(1_411_200);
      4'd3: base = weight_t'(940_800);
      4'd4: base = weight_t'(705_600);
      4'd5: base = weight_t'(564_480);
      4'd6: base = weight_t'(470_400);
      4'd7: base = weight_t'(403_200);
      4'd8: base = weight_t'(352_800);
      default: base = '0;
    endcase
    case (rate)
      RATE_122M88: weight = base;
      RATE_61M44: weight = base >> 1;
      RATE_30M72: weight = base >> 2;
      default: weight = '0;
    endcase
    return weight;
  endfunction

  // True when the running sum plus add less take stays within the budget.
  // The complement of take is take less one, so the last sum is negative
  // exactly when the total does not exceed the budget.
  function automatic logic fits(sum_t sum, sum_t carry, weight_t add, weight_t take);
    csa_t first;
    csa_t second;
    csa_t third;
    sum_t total;
    first  = compress(sum, carry, sum_t'(add));
    second = compress(first.sum, first.carry, ~sum_t'(take));
    third  = compress(second.sum, second.carry, MINUS_BUDGET);
    total  = third.sum + third.carry;
    return total[SUM_W-1];
  endfunction

  // The same with the change already in two rows
  function automatic logic fits_rows(sum_t sum, sum_t carry, csa_t delta);
    csa_t first;
    csa_t second;
    sum_t total;
    first  = compress(sum, carry, delta.sum);
    second = compress(first.sum, first.carry, delta.carry);
    total  = second.sum + second.carry;
    return total[SUM_W-1];
  endfunction

  // Own rate of every stream
  weight_t [NUM_STREAMS-1:0] own_d, own_q;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      own_d[s] = block_weight(stream_cfg_i[s].rate, stream_cfg_i[s].decim);
    end
  end

  // Largest rate of the access's stream, stage 1: old and new rates,
  // junction base
  // verilator lint_off UNUSEDSIGNAL
  stream_cfg_t pick_cfg;
  switch_cfg_t pick_pending;
  // verilator lint_on UNUSEDSIGNAL
  weight_t old_q;
  weight_t new_q;
  logic [BASE_W-1:0] base_q;
  ratio_t interp_q;
  logic [1:0] shift_q;

  assign pick_cfg = stream_cfg_i[stream_i];
  assign pick_pending = pending_i[stream_i];

  // Junction base of every stream, looked up a cycle ahead of the pick, which
  // keeps the table off the access's stream decode. CFG and PENDING_CFG are
  // written at least two cycles before the next access reaches stage 1.
  logic [NUM_STREAMS-1:0][BASE_W-1:0] stream_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_base_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (ratio_in_range(stream_cfg_i[s].decim) && ratio_in_range(pending_i[s].interp)) begin
          stream_base_q[s] <= JUNCTION_BASE[{3'(stream_cfg_i[s].decim-4'd1), 3'(pending_i[s].interp-4'd1)}];
        end else begin
          stream_base_q[s] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_q    <= '0;
      new_q    <= '0;
      base_q   <= '0;
      interp_q <= '0;
      shift_q  <= '0;
    end else begin
      old_q <= own_d[stream_i];
      new_q <= block_weight(pick_pending.rate, pick_pending.decim);
      base_q <= stream_base_q[stream_i];
      interp_q <= pick_cfg.interp;
      shift_q  <= 2'(rate_shift(pick_cfg.rate) - 3'(CPS_SHIFT_MIN));
    end
  end

  // Stage 2: L_old x base as four shifted rows, compressed to two, and the
  // low half of their sum. The adders come out as ripple chains, so the sum
  // is split over stages 2 and 3 and neither carries through all the bits.
  localparam int unsigned LOW_W = WEIGHT_W / 2;
  localparam int unsigned HIGH_W = WEIGHT_W - LOW_W;

  typedef struct packed {
    weight_t sum;
    weight_t carry;
  } weight_rows_t;

  function automatic weight_rows_t compress_weight(weight_t a, weight_t b, weight_t c);
    weight_rows_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  weight_t base;
  weight_t [RATIO_W-1:0] part;
  weight_rows_t part_rows_first;
  weight_rows_t part_rows;
  weight_t rows_sum;
  weight_t rows_carry;
  logic [LOW_W:0] junction_low_q;
  logic [HIGH_W-1:0] junction_sum_high_q;
  logic [HIGH_W-1:0] junction_carry_high_q;
  weight_t larger_q;
  weight_t old_2_q;
  logic [1:0] shift_2_q;

  assign base = weight_t'(base_q);

  always_comb begin
    for (int bit_index = 0; bit_index < RATIO_W; bit_index++) begin
      part[bit_index] = (base << bit_index) & {WEIGHT_W{interp_q[bit_index]}};
    end
  end

  assign part_rows_first = compress_weight(part[0], part[1], part[2]);
  assign part_rows = compress_weight(part_rows_first.sum, part_rows_first.carry, part[3]);
  assign rows_sum = part_rows.sum;
  assign rows_carry = part_rows.carry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      junction_low_q        <= '0;
      junction_sum_high_q   <= '0;
      junction_carry_high_q <= '0;
      larger_q              <= '0;
      old_2_q               <= '0;
      shift_2_q             <= '0;
    end else begin
      junction_low_q <= {1'b0, rows_sum[LOW_W-1:0]} + {1'b0, rows_carry[LOW_W-1:0]};
      junction_sum_high_q <= rows_sum[WEIGHT_W-1:LOW_W];
      junction_carry_high_q <= rows_carry[WEIGHT_W-1:LOW_W];
      larger_q <= (new_q > old_q) ? new_q : old_q;
      old_2_q <= old_q;
      shift_2_q <= shift_q;
    end
  end

  // Stage 3: junction rate before its rate shift, from the high half and the
  // low half's carry. The shift moves to the other side of the compare, which
  // is exact because every junction value divides by 4, and keeps the shifter
  // out of the adder's cycle.
  weight_t junction_q;
  weight_t larger_3_q;
  weight_t larger_up_q;
  weight_t old_3_q;
  logic [1:0] shift_3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      junction_q  <= '0;
      larger_3_q  <= '0;
      larger_up_q <= '0;
      old_3_q     <= '0;
      shift_3_q   <= '0;
    end else begin
      junction_q <= {
        junction_sum_high_q + junction_carry_high_q + HIGH_W'(junction_low_q[LOW_W]),
        junction_low_q[LOW_W-1:0]
      };
      larger_3_q <= larger_q;
      larger_up_q <= larger_q << shift_2_q;
      old_3_q <= old_2_q;
      shift_3_q <= shift_2_q;
    end
  end

  // Stage 4: largest of the three, and the arm's change to the sum as two
  // rows, so the final check adds one row pair less
  weight_t largest_d;
  weight_t largest_q;
  csa_t arm_delta_d;
  csa_t arm_delta_q;

  assign largest_d   = (junction_q > larger_up_q) ? (junction_q >> shift_3_q) : larger_3_q;
  assign arm_delta_d = compress(sum_t'(largest_d), ~sum_t'(old_3_q), MINUS_BUDGET);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      largest_q   <= '0;
      arm_delta_q <= '0;
    end else begin
      largest_q   <= largest_d;
      arm_delta_q <= arm_delta_d;
    end
  end

  // Largest rate of every armed switch, taken from its accepted arm. The
  // capture comes late from the address decode, so it is registered with the
  // largest rate of its cycle and lands in the stream's rate a cycle later.
  // In that cycle the sum reads the registered copy instead.
  weight_t [NUM_STREAMS-1:0] armed_rate_q;
  logic [NUM_STREAMS-1:0] capture_q;
  weight_t capture_rate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q      <= '0;
      capture_rate_q <= '0;
      armed_rate_q   <= '0;
    end else begin
      capture_q      <= capture_i;
      capture_rate_q <= largest_q;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (capture_q[s]) begin
          armed_rate_q[s] <= capture_rate_q;
        end
      end
    end
  end

  // Sum stage 1: the rate each stream counts with. A stream stays counted at
  // its largest rate for a few cycles after its switch clears, while its new
  // CFG reaches the own rate.
  weight_t [NUM_STREAMS-1:0] share_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_q <= '0;
      own_q   <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (!running_i[s]) begin
          share_q[s] <= '0;
        end else if (counted_i[s]) begin
          share_q[s] <= capture_q[s] ? capture_rate_q : armed_rate_q[s];
        end else begin
          share_q[s] <= own_d[s];
        end
      end
      own_q <= own_d;
    end
  end

  // Sum stage 2: eight shares to two rows
  sum_t [NUM_STREAMS-1:0] share;
  csa_t level1_a;
  csa_t level1_b;
  csa_t level2_a;
  csa_t level2_b;
  csa_t level3;
  csa_t level4;
  sum_t total_sum_q;
  sum_t total_carry_q;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      share[s] = sum_t'(share_q[s]);
    end
  end

  assign level1_a = compress(share[0], share[1], share[2]);
  assign level1_b = compress(share[3], share[4], share[5]);
  assign level2_a = compress(level1_a.sum, level1_a.carry, level1_b.sum);
  assign level2_b = compress(level1_b.carry, share[6], share[7]);
  assign level3   = compress(level2_a.sum, level2_a.carry, level2_b.sum);
  assign level4   = compress(level3.sum, level3.carry, level2_b.carry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_sum_q   <= '0;
      total_carry_q <= '0;
    end else begin
      total_sum_q   <= level4.sum;
      total_carry_q <= level4.carry;
    end
  end

  // Sum stage 3: against the budget. An arming stream runs and is not
  // counted, so its own rate in the sum gives way to its largest rate.
  logic [NUM_STREAMS-1:0] enable_ok_q;
  logic arm_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_ok_q <= '0;
      arm_ok_q    <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        enable_ok_q[s] <= fits(total_sum_q, total_carry_q, own_q[s], '0);
      end
      arm_ok_q <= fits_rows(total_sum_q, total_carry_q, arm_delta_q);
    end
  end

  assign enable_ok_o = enable_ok_q;
  assign arm_ok_o    = arm_ok_q;

  // L_old x base of stage 2 in one piece, for the check of its split sum
`ifndef SYNTHESIS
  weight_t product_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
    end else begin
      product_q <= weight_t'(base * weight_t'(interp_q));
    end
  end
`endif

  // verilog_format: off
  `BBY_ASSERT_INIT(a_table_exact, junction_table_exact(),
      "bby_csr_budget: the rate unit must be a multiple of every 16 x M x L")
  `BBY_ASSERT(a_inputs_known, !$isunknown({running_i, counted_i, capture_i}))
  `BBY_ASSERT(a_one_capture, $onehot0(capture_i))
  `BBY_ASSERT(a_junction_rows, weight_t'({junction_sum_high_q, LOW_W'(0)}
      + {junction_carry_high_q, LOW_W'(0)} + weight_t'(junction_low_q)) == product_q)
  `BBY_ASSERT(a_total_fits, sum_t'(total_sum_q + total_carry_q) < (sum_t'(1) << (SUM_W - 2)))
  // verilog_format: on

endmodule
