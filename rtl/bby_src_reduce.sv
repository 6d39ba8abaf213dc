// Reduction tree of one channel of the resampler engine, from partial products
// to ordered sums
//
// Every value in the tree is kept as WORDS words: unsigned low words with room
// for carries and a signed top word. Each step adds every word alone and moves
// the carries of a word into the next word one step later, so no carry runs
// across the whole sum before the last step. The steps are products, atoms
// (runs of slots that no L splits), sums over groups of three atoms and
// lanes, and at last the exact 40-bit sums in output order. The I and Q
// channels have a tree each, and each tree decodes its own run selects and
// output order, which keeps the fan-out of those registers low.

`include "bby_assert.svh"

module bby_src_reduce
  import bby_pkg::*;
  import bby_src_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Block valid, L and M of the partial products
    input  logic                              valid_i,
    input  ratio_t                            interp_i,
    input  ratio_t                            decim_i,
    input  part_t  [    SLOTS-1:0][PARTS-1:0] part_i,
    output acc_t   [RATIO_MAX-1:0]            sum_o
);

  localparam int unsigned GROUP_ATOMS = 3;
  localparam int unsigned GROUPS = (ATOMS + GROUP_ATOMS - 1) / GROUP_ATOMS;
  localparam int unsigned LOWS = WORDS - 1;

  // A top word holds the sum of so many products, less the carries still in
  // the low words, with nothing to spare.
  function automatic int top_width(int products);
    int unsigned scale = 2 ** (SAMPLE_W + COEF_W - 2 - TOP_SHIFT);
    int unsigned slack = 2 ** (LOW_W - WORD_W) + 1;
    return $clog2(products * scale + slack + 1) + 1;
  endfunction

  function automatic int largest_run(int atoms);
    int largest = 0;
    for (int first = 0; first < ATOMS; first += atoms) begin
      int last = (first + atoms < ATOMS) ? first + atoms : ATOMS;
      if (int'(ATOM_BOUNDS[last]) - int'(ATOM_BOUNDS[first]) > largest) begin
        largest = int'(ATOM_BOUNDS[last]) - int'(ATOM_BOUNDS[first]);
      end
    end
    return largest;
  endfunction

  localparam int unsigned PRODUCT_TOP_W = top_width(1);
  localparam int unsigned ATOM_TOP_W = top_width(largest_run(1));
  localparam int unsigned GROUP_TOP_W = top_width(largest_run(GROUP_ATOMS));
  localparam int unsigned LANE_TOP_W = top_width(SLOTS);

  typedef logic signed [PRODUCT_TOP_W-1:0] product_top_t;
  typedef logic signed [ATOM_TOP_W-1:0] atom_top_t;
  typedef logic signed [GROUP_TOP_W-1:0] group_top_t;
  typedef logic signed [LANE_TOP_W-1:0] lane_top_t;
  typedef logic signed [TOP_W-1:0] top_t;

  // Runs of neighbouring atoms inside a group, by first and last atom
  localparam int unsigned RUNS = GROUP_ATOMS * (GROUP_ATOMS + 1) / 2;

  function automatic int run_first(int run);
    int index = 0;
    int first = 0;
    for (int a = 0; a < GROUP_ATOMS; a++) begin
      for (int b = a; b < GROUP_ATOMS; b++) begin
        if (index == run) begin
          first = a;
        end
        index++;
      end
    end
    return first;
  endfunction

  function automatic int run_last(int run);
    int index = 0;
    int last = 0;
    for (int a = 0; a < GROUP_ATOMS; a++) begin
      for (int b = a; b < GROUP_ATOMS; b++) begin
        if (index == run) begin
          last = b;
        end
        index++;
      end
    end
    return last;
  endfunction

  // The atoms of a lane that fall in one group always form one run. For every
  // lane, group and run, the values of L for which the lane owns exactly that run.
  typedef ratio_mask_t [RATIO_MAX-1:0][GROUPS-1:0][RUNS-1:0] run_table_t;

  function automatic run_table_t run_table();
    run_table_t table_bits = '0;
    for (int r = 0; r < RATIO_MAX; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int l = 0; l < RATIO_MAX; l++) begin
          int first = GROUP_ATOMS;
          int last = -1;
          for (int k = 0; k < GROUP_ATOMS && g * GROUP_ATOMS + k < ATOMS; k++) begin
            if (LANE_RATIOS[r][g*GROUP_ATOMS+k][l]) begin
              if (k < first) begin
                first = k;
              end
              last = k;
            end
          end
          for (int u = 0; u < RUNS; u++) begin
            if (run_first(u) == first && run_last(u) == last) begin
              table_bits[r][g][u][l] = 1'b1;
            end
          end
        end
      end
    end
    return table_bits;
  endfunction

  localparam run_table_t RUN_RATIOS = run_table();

  // Ratio alongside the products, atoms and groups in turn
  localparam int unsigned STEP_PRODUCTS = 0;
  localparam int unsigned STEP_GROUPS = 2;

  ratio_t [STEP_GROUPS:0] interp_q;
  ratio_t [STEP_GROUPS:0] decim_q;

  // Run selects and output order, decoded a stage ahead of their use
  logic [RATIO_MAX-1:0][GROUPS-1:0][RUNS-1:0] run_select_d, run_select_q;
  logic [RATIO_MAX-1:0][RATIO_MAX-1:0] order_d, order_q;

  always_comb begin
    ratio_mask_t lane_ratio;
    pair_mask_t  output_pair;
    lane_ratio = decode_ratio(interp_q[STEP_PRODUCTS]);
    for (int r = 0; r < RATIO_MAX; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int u = 0; u < RUNS; u++) begin
          run_select_d[r][g][u] = (lane_ratio & RUN_RATIOS[r][g][u]) != '0;
        end
      end
    end
    output_pair = decode_pair(interp_q[STEP_GROUPS], decim_q[STEP_GROUPS]);
    for (int l = 0; l < RATIO_MAX; l++) begin
      for (int r = 0; r < RATIO_MAX; r++) begin
        order_d[l][r] = (output_pair & OUTPUT_PAIRS[l][r]) != '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interp_q     <= '0;
      decim_q      <= '0;
      run_select_q <= '0;
      order_q      <= '0;
    end else begin
      interp_q     <= {interp_q[STEP_GROUPS-1:0], interp_i};
      decim_q      <= {decim_q[STEP_GROUPS-1:0], decim_i};
      run_select_q <= run_select_d;
      order_q      <= order_d;
    end
  end

  // Products
  //
  // The datapath registers carry no reset, only the ordered sums do.
  low_t [SLOTS-1:0][LOWS-1:0] product_low_d, product_low_q;
  product_top_t [SLOTS-1:0] product_top_d, product_top_q;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      product_low_d[s] = '0;
      product_top_d[s] = '0;
      for (int k = 0; k < PARTS; k++) begin
        acc_t weighted;
        weighted = ACC_W'(part_i[s][k]) <<< part_shift(k);
        for (int j = 0; j < LOWS; j++) begin
          product_low_d[s][j] += LOW_W'(weighted[j*WORD_W+:WORD_W]);
        end
        product_top_d[s] += PRODUCT_TOP_W'(weighted >>> TOP_SHIFT);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    product_low_q <= product_low_d;
    product_top_q <= product_top_d;
  end

  // Atoms
  low_t [ATOMS-1:0][LOWS-1:0] atom_low_d, atom_low_q;
  atom_top_t [ATOMS-1:0] atom_top_d, atom_top_q;

  always_comb begin
    for (int a = 0; a < ATOMS; a++) begin
      atom_low_d[a] = '0;
      atom_top_d[a] = '0;
      for (int s = int'(ATOM_BOUNDS[a]); s < int'(ATOM_BOUNDS[a+1]); s++) begin
        for (int j = 0; j < LOWS; j++) begin
          atom_low_d[a][j] += LOW_W'(product_low_q[s][j][WORD_W-1:0]);
          if (j > 0) begin
            atom_low_d[a][j] += LOW_W'(product_low_q[s][j-1][LOW_W-1:WORD_W]);
          end
        end
        atom_top_d[a] += ATOM_TOP_W'(product_top_q[s])
            + ATOM_TOP_W'(product_low_q[s][LOWS-1][LOW_W-1:WORD_W]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    atom_low_q <= atom_low_d;
    atom_top_q <= atom_top_d;
  end

  // Sums of every run in every group, and each lane picks the run it owns. The
  // selects act after the adders because masking the adder inputs put their
  // fan-out of some 200 bits ahead of the carries and missed the cycle by 100 ps.
  low_t [GROUPS-1:0][RUNS-1:0][LOWS-1:0] run_low;
  group_top_t [GROUPS-1:0][RUNS-1:0] run_top;
  low_t [RATIO_MAX-1:0][GROUPS-1:0][LOWS-1:0] group_low_d, group_low_q;
  group_top_t [RATIO_MAX-1:0][GROUPS-1:0] group_top_d, group_top_q;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int u = 0; u < RUNS; u++) begin
        run_low[g][u] = '0;
        run_top[g][u] = '0;
        for (int k = run_first(u); k <= run_last(u) && g * GROUP_ATOMS + k < ATOMS; k++) begin
          for (int j = 0; j < LOWS; j++) begin
            run_low[g][u][j] += LOW_W'(atom_low_q[g*GROUP_ATOMS+k][j][WORD_W-1:0]);
            if (j > 0) begin
              run_low[g][u][j] += LOW_W'(atom_low_q[g*GROUP_ATOMS+k][j-1][LOW_W-1:WORD_W]);
            end
          end
          run_top[g][u] += GROUP_TOP_W'(atom_top_q[g*GROUP_ATOMS+k])
              + GROUP_TOP_W'(atom_low_q[g*GROUP_ATOMS+k][LOWS-1][LOW_W-1:WORD_W]);
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RATIO_MAX; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_low_d[r][g] = '0;
        group_top_d[r][g] = '0;
        for (int u = 0; u < RUNS; u++) begin
          if (run_select_q[r][g][u]) begin
            group_low_d[r][g] |= run_low[g][u];
            group_top_d[r][g] |= run_top[g][u];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    group_low_q <= group_low_d;
    group_top_q <= group_top_d;
  end

  // Lanes
  low_t [RATIO_MAX-1:0][LOWS-1:0] lane_low_d, lane_low_q;
  lane_top_t [RATIO_MAX-1:0] lane_top_d, lane_top_q;

  always_comb begin
    for (int r = 0; r < RATIO_MAX; r++) begin
      lane_low_d[r] = '0;
      lane_top_d[r] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        for (int j = 0; j < LOWS; j++) begin
          lane_low_d[r][j] += LOW_W'(group_low_q[r][g][j][WORD_W-1:0]);
          if (j > 0) begin
            lane_low_d[r][j] += LOW_W'(group_low_q[r][g][j-1][LOW_W-1:WORD_W]);
          end
        end
        lane_top_d[r] += LANE_TOP_W'(group_top_q[r][g])
            + LANE_TOP_W'(group_low_q[r][g][LOWS-1][LOW_W-1:WORD_W]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lane_low_q <= lane_low_d;
    lane_top_q <= lane_top_d;
  end

  // Exact sums in output order
  acc_t [RATIO_MAX-1:0] lane;
  acc_t [RATIO_MAX-1:0] sum_d, sum_q;

  always_comb begin
    for (int r = 0; r < RATIO_MAX; r++) begin
      logic [LOW_W:0] word;
      top_t top;
      word = '0;
      for (int j = 0; j < LOWS; j++) begin
        word = (LOW_W + 1)'(lane_low_q[r][j]) + (LOW_W + 1)'(word[LOW_W:WORD_W]);
        lane[r][j*WORD_W+:WORD_W] = word[WORD_W-1:0];
      end
      top = TOP_W'(lane_top_q[r]) + TOP_W'(word[LOW_W:WORD_W]);
      lane[r][ACC_W-1:TOP_SHIFT] = top;
    end
  end

  always_comb begin
    for (int l = 0; l < RATIO_MAX; l++) begin
      sum_d[l] = '0;
      for (int r = 0; r < RATIO_MAX; r++) begin
        if (order_q[l][r]) begin
          sum_d[l] |= lane[r];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else begin
      sum_q <= sum_d;
    end
  end

  assign sum_o = sum_q;

  // Assertions
  // verilog_format: off
  // Valid of the products, atoms, groups, lanes and sums in turn
`ifndef SYNTHESIS
  logic [REDUCE_STAGES-1:0] valid_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[REDUCE_STAGES-2:0], valid_i};
    end
  end

  // A lane takes at most one run of a group, and every atom belongs to
  // exactly one lane
  logic [ATOMS-1:0][RATIO_MAX-1:0] owners;

  always_comb begin
    owners = '0;
    for (int r = 0; r < RATIO_MAX; r++) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int u = 0; u < RUNS; u++) begin
          for (int k = run_first(u); k <= run_last(u) && g * GROUP_ATOMS + k < ATOMS; k++) begin
            owners[g*GROUP_ATOMS+k][r] |= run_select_q[r][g][u];
          end
        end
      end
    end
  end

  for (genvar r = 0; r < RATIO_MAX; r++) begin : g_run_assert
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      `BBY_ASSERT_MESSAGE(a_one_run, valid_pipe_q[1] |-> $onehot0(run_select_q[r][g]),
          $sformatf("reduce: lane %0d takes more than one run of group %0d", r, g))
    end
  end

  for (genvar a = 0; a < ATOMS; a++) begin : g_atom_assert
    `BBY_ASSERT_MESSAGE(a_one_owner, valid_pipe_q[1] |-> $onehot(owners[a]),
        $sformatf("reduce: atom %0d is not in exactly one lane", a))
  end

  for (genvar l = 0; l < RATIO_MAX; l++) begin : g_assert
    `BBY_ASSERT_MESSAGE(a_one_lane, valid_pipe_q[3] |-> $onehot0(order_q[l]),
        $sformatf("reduce: output %0d takes more than one lane", l))
  end
`endif

  `BBY_ASSERT_MESSAGE(a_sums_known, valid_pipe_q[REDUCE_STAGES-1] |-> !$isunknown(sum_q),
      "reduce: unknown sum for a valid block")
  // verilog_format: on

endmodule
