// Polyphase engine of the resampler, one block of L outputs per grant
//
// Tap t of h serves output l of every block with t mod L = (l M) mod L, so the
// 48 complex MAC slots hold the taps sorted by that residue and each residue
// owns a contiguous run of slots. Products are summed into atoms, the runs of
// slots that no L splits, each residue lane adds the atoms of its run, and the
// lanes are put in output order at the end. The block leaves exactly LATENCY
// cycles after its grant. The structure is the optimum polyphase realisation of
// "Polyphase Realisation of Fractional Sample Rate Converters", Section 2.

// Datapath registers carry no reset, only the block control does
// verilator lint_off SYNCASYNCNET
module bby_src_engine
  import bby_pkg::*;
#(
    parameter int unsigned WINDOW = TAPS_MAX + RATIO_MAX - 1
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               grant_valid_i,
    input  stream_t                                            grant_stream_i,
    input  logic       [NUM_STREAMS-1:0]                       start_tag_i,
    input  ratio_t     [NUM_STREAMS-1:0]                       interp_i,
    input  ratio_t     [NUM_STREAMS-1:0]                       decim_i,
    input  logic       [NUM_STREAMS-1:0][      COEF_SET_W-1:0] coef_set_i,
    input  sample_t    [NUM_STREAMS-1:0][          WINDOW-1:0] window_i_i,
    input  sample_t    [NUM_STREAMS-1:0][          WINDOW-1:0] window_q_i,
    input  logic       [NUM_STREAMS-1:0][$clog2(WINDOW+1)-1:0] fill_i,
    input  coef_t      [  COEF_SETS-1:0][        TAPS_MAX-1:0] coef_i,
    input  logic       [  COEF_SETS-1:0][             TAP_W:0] tap_count_i,
    input  logic       [NUM_STREAMS-1:0]                       clear_i,
    output logic                                               block_valid_o,
    output block_out_t                                         block_o
);

  // Grant to block_valid_o, in cycles
  localparam int unsigned LATENCY = SRC_LATENCY;

  localparam int unsigned SLOTS = TAPS_MAX;
  localparam int unsigned PAIRS = RATIO_MAX * RATIO_MAX;
  localparam int unsigned BOUND_W = $clog2(SLOTS + 1);
  localparam int unsigned FILL_W = $clog2(WINDOW + 1);
  localparam int unsigned PRODUCT_W = SAMPLE_W + COEF_W;

  typedef logic [PAIRS-1:0] pair_mask_t;
  typedef logic [RATIO_MAX-1:0] ratio_mask_t;

  // Slot layout

  function automatic int gcd(int a, int b);
    int x = a;
    int y = b;
    int t;
    while (y != 0) begin
      t = x % y;
      x = y;
      y = t;
    end
    return x;
  endfunction

  function automatic int residue_taps(int interp, int residue);
    return (TAPS_MAX - residue + interp - 1) / interp;
  endfunction

  function automatic int segment_start(int interp, int residue);
    int start = 0;
    for (int r = 0; r < residue; r++) start += residue_taps(interp, r);
    return start;
  endfunction

  function automatic int slot_residue(int interp, int slot);
    int residue = 0;
    for (int r = 1; r < interp; r++) begin
      if (slot >= segment_start(interp, r)) residue = r;
    end
    return residue;
  endfunction

  function automatic int slot_tap(int interp, int slot);
    int residue = slot_residue(interp, slot);
    return residue + (slot - segment_start(interp, residue)) * interp;
  endfunction

  function automatic int residue_output(int interp, int decim, int residue);
    int branch = 0;
    for (int l = 0; l < interp; l++) begin
      if ((l * decim) % interp == residue) branch = l;
    end
    return branch;
  endfunction

  // Window entry 0 is the newest sample and entry M-1 the first input of the
  // block. Output l of the block reads its tap i of the residue run p - p_l + i
  // samples further back, p_l = floor(l M / L) and p = p_(L-1).
  function automatic int slot_position(int interp, int decim, int slot);
    int residue = slot_residue(interp, slot);
    int branch = residue_output(interp, decim, residue);
    int delay = ((interp - 1) * decim) / interp - (branch * decim) / interp;
    return decim - 1 + delay + (slot - segment_start(interp, residue));
  endfunction

  function automatic int pair_code(int interp, int decim);
    return (interp - 1) * RATIO_MAX + (decim - 1);
  endfunction

  // Atoms lie between the segment starts of every L
  function automatic logic is_boundary(int slot);
    logic found = 1'b0;
    for (int interp = 2; interp <= RATIO_MAX; interp++) begin
      for (int residue = 1; residue < interp; residue++) begin
        if (segment_start(interp, residue) == slot) found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic int count_atoms();
    int count = 1;
    for (int slot = 1; slot < SLOTS; slot++) begin
      if (is_boundary(slot)) count++;
    end
    return count;
  endfunction

  localparam int unsigned ATOMS = count_atoms();

  function automatic int largest_atom();
    int largest = 0;
    int start = 0;
    for (int slot = 1; slot <= SLOTS; slot++) begin
      if (slot == SLOTS || is_boundary(slot)) begin
        if (slot - start > largest) largest = slot - start;
        start = slot;
      end
    end
    return largest;
  endfunction

  localparam int unsigned ATOM_W = PRODUCT_W + $clog2(largest_atom() + 1);

  typedef logic [ATOMS:0][BOUND_W-1:0] atom_bounds_t;

  function automatic atom_bounds_t atom_bounds();
    atom_bounds_t bounds;
    int atom = 0;
    bounds = '0;
    for (int slot = 1; slot < SLOTS; slot++) begin
      if (is_boundary(slot)) begin
        atom++;
        bounds[atom] = BOUND_W'(slot);
      end
    end
    bounds[ATOMS] = BOUND_W'(SLOTS);
    return bounds;
  endfunction

  localparam atom_bounds_t ATOM_BOUNDS = atom_bounds();

  // Routing tables

  typedef pair_mask_t [SLOTS-1:0][WINDOW-1:0] position_table_t;
  typedef ratio_mask_t [SLOTS-1:0][TAPS_MAX-1:0] tap_table_t;
  typedef ratio_mask_t [RATIO_MAX-1:0][ATOMS-1:0] lane_table_t;
  typedef pair_mask_t [RATIO_MAX-1:0][RATIO_MAX-1:0] output_table_t;

  function automatic position_table_t position_table();
    position_table_t table_bits;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int position = 0; position < WINDOW; position++) table_bits[slot][position] = '0;
    end
    for (int interp = 1; interp <= RATIO_MAX; interp++) begin
      for (int decim = 1; decim <= RATIO_MAX; decim++) begin
        if (gcd(interp, decim) == 1) begin
          for (int slot = 0; slot < SLOTS; slot++) begin
            table_bits[slot][slot_position(interp, decim, slot)][pair_code(interp, decim)] = 1'b1;
          end
        end
      end
    end
    return table_bits;
  endfunction

  function automatic tap_table_t tap_table();
    tap_table_t table_bits;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int tap = 0; tap < TAPS_MAX; tap++) table_bits[slot][tap] = '0;
    end
    for (int interp = 1; interp <= RATIO_MAX; interp++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        table_bits[slot][slot_tap(interp, slot)][interp-1] = 1'b1;
      end
    end
    return table_bits;
  endfunction

  function automatic lane_table_t lane_table();
    lane_table_t table_bits = '0;
    int first;
    int last;
    for (int interp = 1; interp <= RATIO_MAX; interp++) begin
      for (int lane = 0; lane < interp; lane++) begin
        first = segment_start(interp, lane);
        last  = segment_start(interp, lane + 1);
        for (int atom = 0; atom < ATOMS; atom++) begin
          if (int'(ATOM_BOUNDS[atom]) >= first && int'(ATOM_BOUNDS[atom+1]) <= last) begin
            table_bits[lane][atom][interp-1] = 1'b1;
          end
        end
      end
    end
    return table_bits;
  endfunction

  function automatic output_table_t output_table();
    output_table_t table_bits = '0;
    for (int interp = 1; interp <= RATIO_MAX; interp++) begin
      for (int decim = 1; decim <= RATIO_MAX; decim++) begin
        if (gcd(interp, decim) == 1) begin
          for (int l = 0; l < interp; l++) begin
            table_bits[l][(l*decim)%interp][pair_code(interp, decim)] = 1'b1;
          end
        end
      end
    end
    return table_bits;
  endfunction

  localparam position_table_t POSITION_PAIRS = position_table();
  localparam tap_table_t TAP_RATIOS = tap_table();
  localparam lane_table_t LANE_RATIOS = lane_table();
  localparam output_table_t OUTPUT_PAIRS = output_table();

  function automatic pair_mask_t decode_pair(ratio_t interp, ratio_t decim);
    pair_mask_t pair = '0;
    for (int l = 1; l <= RATIO_MAX; l++) begin
      for (int m = 1; m <= RATIO_MAX; m++) begin
        pair[pair_code(l, m)] = (interp == ratio_t'(l)) && (decim == ratio_t'(m));
      end
    end
    return pair;
  endfunction

  function automatic ratio_mask_t decode_ratio(ratio_t interp);
    ratio_mask_t ratio = '0;
    for (int l = 1; l <= RATIO_MAX; l++) ratio[l-1] = (interp == ratio_t'(l));
    return ratio;
  endfunction

  // Block control along the pipeline, stage k registered k cycles after the grant
  logic [LATENCY:1] valid_q;
  stream_t [LATENCY:1] stream_q;
  ratio_t [LATENCY:1] interp_q;
  ratio_t [LATENCY:1] decim_q;
  logic [LATENCY:1] start_q;
  logic [COEF_SET_W-1:0] coef_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      stream_q   <= '0;
      interp_q   <= '0;
      decim_q    <= '0;
      start_q    <= '0;
      coef_set_q <= '0;
    end else begin
      valid_q[1]  <= grant_valid_i && !clear_i[grant_stream_i];
      stream_q[1] <= grant_stream_i;
      interp_q[1] <= interp_i[grant_stream_i];
      decim_q[1]  <= decim_i[grant_stream_i];
      start_q[1]  <= start_tag_i[grant_stream_i];
      coef_set_q  <= coef_set_i[grant_stream_i];
      for (int k = 2; k <= LATENCY; k++) begin
        valid_q[k]  <= valid_q[k-1] && !clear_i[stream_q[k-1]];
        stream_q[k] <= stream_q[k-1];
        interp_q[k] <= interp_q[k-1];
        decim_q[k]  <= decim_q[k-1];
        start_q[k]  <= start_q[k-1];
      end
    end
  end

  // Stage 2: window and coefficient routing
  sample_t [WINDOW-1:0] window_i;
  sample_t [WINDOW-1:0] window_q;
  coef_t [TAPS_MAX-1:0] set_coef;
  logic [TAP_W:0] set_taps;
  pair_mask_t route_pair;
  ratio_mask_t route_ratio;
  sample_t [SLOTS-1:0] operand_i_d, operand_q_d;
  coef_t [SLOTS-1:0] operand_coef_d;
  logic signed [SLOTS-1:0][SAMPLE_W-1:0] operand_i_q, operand_q_q;
  logic signed [SLOTS-1:0][COEF_W-1:0] operand_coef_q;

  // The history of a granted stream shifts again two cycles after its grant at
  // the earliest, so the window is read here from the registered stream number.
  logic [FILL_W-1:0] fill;

  assign fill = fill_i[stream_q[1]];

  always_comb begin
    for (int v = 0; v < WINDOW; v++) begin
      window_i[v] = (FILL_W'(v) < fill) ? window_i_i[stream_q[1]][v] : '0;
      window_q[v] = (FILL_W'(v) < fill) ? window_q_i[stream_q[1]][v] : '0;
    end
  end

  assign set_taps    = tap_count_i[coef_set_q];
  assign route_pair  = decode_pair(interp_q[1], decim_q[1]);
  assign route_ratio = decode_ratio(interp_q[1]);

  always_comb begin
    for (int t = 0; t < TAPS_MAX; t++) begin
      set_coef[t] = ((TAP_W + 1)'(t) < set_taps) ? coef_i[coef_set_q][t] : '0;
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      operand_i_d[s] = '0;
      operand_q_d[s] = '0;
      operand_coef_d[s] = '0;
      for (int v = 0; v < WINDOW; v++) begin
        if ((route_pair & POSITION_PAIRS[s][v]) != '0) begin
          operand_i_d[s] |= window_i[v];
          operand_q_d[s] |= window_q[v];
        end
      end
      for (int t = 0; t < TAPS_MAX; t++) begin
        if ((route_ratio & TAP_RATIOS[s][t]) != '0) begin
          operand_coef_d[s] |= set_coef[t];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    operand_i_q    <= operand_i_d;
    operand_q_q    <= operand_q_d;
    operand_coef_q <= operand_coef_d;
  end

  // Stage 3: products summed into atoms
  logic signed [ATOMS-1:0][ATOM_W-1:0] atom_i_d, atom_q_d;
  logic signed [ATOMS-1:0][ATOM_W-1:0] atom_i_q, atom_q_q;

  always_comb begin
    for (int a = 0; a < ATOMS; a++) begin
      atom_i_d[a] = '0;
      atom_q_d[a] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (s >= int'(ATOM_BOUNDS[a]) && s < int'(ATOM_BOUNDS[a+1])) begin
          atom_i_d[a] = atom_i_d[a] + ATOM_W'($signed(operand_i_q[s]) * $signed(operand_coef_q[s]));
          atom_q_d[a] = atom_q_d[a] + ATOM_W'($signed(operand_q_q[s]) * $signed(operand_coef_q[s]));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    atom_i_q <= atom_i_d;
    atom_q_q <= atom_q_d;
  end

  // Stage 4: lane sums
  ratio_mask_t lane_ratio;
  logic signed [RATIO_MAX-1:0][ACC_W-1:0] lane_i_d, lane_q_d;
  logic signed [RATIO_MAX-1:0][ACC_W-1:0] lane_i_q, lane_q_q;

  assign lane_ratio = decode_ratio(interp_q[3]);

  always_comb begin
    for (int r = 0; r < RATIO_MAX; r++) begin
      lane_i_d[r] = '0;
      lane_q_d[r] = '0;
      for (int a = 0; a < ATOMS; a++) begin
        if ((lane_ratio & LANE_RATIOS[r][a]) != '0) begin
          lane_i_d[r] = lane_i_d[r] + ACC_W'($signed(atom_i_q[a]));
          lane_q_d[r] = lane_q_d[r] + ACC_W'($signed(atom_q_q[a]));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lane_i_q <= lane_i_d;
    lane_q_q <= lane_q_d;
  end

  // Stage 5: output order
  pair_mask_t output_pair;
  logic [RATIO_MAX-1:0][ACC_W-1:0] sum_i_d, sum_q_d;
  logic [RATIO_MAX-1:0][ACC_W-1:0] sum_i_q, sum_q_q;

  assign output_pair = decode_pair(interp_q[4], decim_q[4]);

  always_comb begin
    for (int l = 0; l < RATIO_MAX; l++) begin
      sum_i_d[l] = '0;
      sum_q_d[l] = '0;
      for (int r = 0; r < RATIO_MAX; r++) begin
        if ((output_pair & OUTPUT_PAIRS[l][r]) != '0) begin
          sum_i_d[l] |= lane_i_q[r];
          sum_q_d[l] |= lane_q_q[r];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_i_q <= '0;
      sum_q_q <= '0;
    end else begin
      sum_i_q <= sum_i_d;
      sum_q_q <= sum_q_d;
    end
  end

  assign block_valid_o          = valid_q[LATENCY];
  assign block_o.stream         = stream_q[LATENCY];
  assign block_o.count          = interp_q[LATENCY];
  assign block_o.start_of_frame = start_q[LATENCY];
  assign block_o.i_sum          = sum_i_q;
  assign block_o.q_sum          = sum_q_q;

  // Assertions
`ifndef SYNTHESIS
  property p_ratio_valid;
    @(posedge clk_i) disable iff (!rst_ni)
      valid_q[1] |-> interp_q[1] >= ratio_t'(1) && interp_q[1] <= ratio_t'(RATIO_MAX) &&
                     decim_q[1] >= ratio_t'(1) && decim_q[1] <= ratio_t'(RATIO_MAX);
  endproperty
  assert property (p_ratio_valid)
  else $error("engine: block granted with L or M outside 1 to %0d", RATIO_MAX);

  property p_pair_coprime;
    @(posedge clk_i) disable iff (!rst_ni) valid_q[1] |-> (route_pair & OUTPUT_PAIRS[0][0]) != '0;
  endproperty
  assert property (p_pair_coprime)
  else $error("engine: L and M are not coprime");
`endif

endmodule
