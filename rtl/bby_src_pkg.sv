// Slot layout and routing tables of the resampler engine
package bby_src_pkg;

  import bby_pkg::*;

  // History of 48 taps at L = 1 behind the M - 1 newer inputs of a block
  localparam int unsigned WINDOW = TAPS_MAX + RATIO_MAX - 1;
  localparam int unsigned FILL_W = $clog2(WINDOW + 1);

  localparam int unsigned SLOTS = TAPS_MAX;
  localparam int unsigned PAIRS = RATIO_MAX * RATIO_MAX;
  localparam int unsigned BOUND_W = $clog2(SLOTS + 1);

  typedef logic [PAIRS-1:0] pair_mask_t;
  typedef logic [RATIO_MAX-1:0] ratio_mask_t;

  // A product is formed from partial products of an 8-bit sample piece and a
  // 6-bit span of the coefficient. Only the top sample piece is signed.
  localparam int unsigned SAMPLE_PIECE_W = 8;
  localparam int unsigned SAMPLE_PIECES = SAMPLE_W / SAMPLE_PIECE_W;
  localparam int unsigned COEF_PIECE_W = 6;
  localparam int unsigned COEF_PIECES = COEF_W / COEF_PIECE_W;
  localparam int unsigned PARTS = SAMPLE_PIECES * COEF_PIECES;
  localparam int unsigned PART_W = SAMPLE_PIECE_W + COEF_PIECE_W + 2;

  typedef logic signed [PART_W-1:0] part_t;

  // Coefficients reach the multipliers as radix-4 digits from -2 to 2, each a
  // sign, a one and a two flag
  localparam int unsigned DIGITS = COEF_W / 2;
  localparam int unsigned PIECE_DIGITS = COEF_PIECE_W / 2;

  typedef logic [DIGITS-1:0] digits_t;

  // Weight of a partial product
  function automatic int part_shift(int part);
    return (part % SAMPLE_PIECES) * SAMPLE_PIECE_W + (part / SAMPLE_PIECES) * COEF_PIECE_W;
  endfunction

  // Sums are carried as words of WORD_W bits, each but the top one unsigned
  // with room for the carries of up to eight terms. A word passes its carries
  // to the next word one stage later, so no stage propagates a carry across
  // more than one word.
  localparam int unsigned WORD_W = 14;
  localparam int unsigned WORDS = 3;
  localparam int unsigned LOW_W = WORD_W + 3;
  localparam int unsigned TOP_SHIFT = WORD_W * (WORDS - 1);
  localparam int unsigned TOP_W = ACC_W - TOP_SHIFT;

  typedef logic [LOW_W-1:0] low_t;

  // Register stages of a reduction tree, from products to ordered sums
  localparam int unsigned REDUCE_STAGES = 5;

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
    for (int r = 0; r < residue; r++) begin
      start += residue_taps(interp, r);
    end
    return start;
  endfunction

  function automatic int slot_residue(int interp, int slot);
    int residue = 0;
    for (int r = 1; r < interp; r++) begin
      if (slot >= segment_start(interp, r)) begin
        residue = r;
      end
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
      if ((l * decim) % interp == residue) begin
        branch = l;
      end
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
        if (segment_start(interp, residue) == slot) begin
          found = 1'b1;
        end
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
      for (int position = 0; position < WINDOW; position++) begin
        table_bits[slot][position] = '0;
      end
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
      for (int tap = 0; tap < TAPS_MAX; tap++) begin
        table_bits[slot][tap] = '0;
      end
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
    for (int l = 1; l <= RATIO_MAX; l++) begin
      ratio[l-1] = (interp == ratio_t'(l));
    end
    return ratio;
  endfunction

endpackage
