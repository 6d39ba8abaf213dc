// Code word harness: encoder, up to two flipped bits, then the decoder
module bby_ecc_formal
  import bby_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic [BANK_DATA_W-1:0] data_i,
    input  logic [            1:0] flips_i,
    input  logic [ CODE_BIT_W-1:0] bit_a_i,
    input  logic [ CODE_BIT_W-1:0] bit_b_i,
    output logic                   valid_o,
    output logic [BANK_DATA_W-1:0] data_o,
    output logic                   corrected_o,
    output logic                   uncorrectable_o,
    output logic [    CHECK_W-1:0] syndrome_o
);

  localparam int unsigned STAGES = 2;

  // Encode and flip
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] flip_mask;
  logic flips_legal;

  bby_ecc_encode u_encode (
      .data_i(data_i),
      .code_o(code)
  );

  always_comb begin
    flip_mask = '0;
    if (flips_i != 2'd0) begin
      flip_mask[bit_a_i] = 1'b1;
    end
    if (flips_i == 2'd2) begin
      flip_mask[bit_b_i] = 1'b1;
    end
  end

  assign flips_legal = flips_i <= 2'd2
      && (flips_i == 2'd0 || 32'(bit_a_i) < CODE_W)
      && (flips_i != 2'd2 || (32'(bit_b_i) < CODE_W && bit_b_i != bit_a_i));

  bby_ecc_decode u_decode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (valid_i),
      .code_i         (code ^ flip_mask),
      .valid_o        (valid_o),
      .data_o         (data_o),
      .corrected_o    (corrected_o),
      .uncorrectable_o(uncorrectable_o),
      .syndrome_o     (syndrome_o)
  );

  // The flips on their own, for the syndrome relation below
  logic mask_valid;
  logic [BANK_DATA_W-1:0] mask_data;
  logic mask_corrected;
  logic mask_uncorrectable;
  logic [CHECK_W-1:0] mask_syndrome;
  logic linear_right;

  bby_ecc_decode u_decode_mask (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (valid_i),
      .code_i         (flip_mask),
      .valid_o        (mask_valid),
      .data_o         (mask_data),
      .corrected_o    (mask_corrected),
      .uncorrectable_o(mask_uncorrectable),
      .syndrome_o     (mask_syndrome)
  );

  assign linear_right = u_decode.syndrome_d == u_decode_mask.syndrome_d;

  // Inputs carried beside the pipeline
  logic [STAGES-1:0] valid_past_q;
  logic [STAGES-1:0][BANK_DATA_W-1:0] data_past_q;
  logic [STAGES-1:0][1:0] flips_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_past_q <= '0;
    end else begin
      valid_past_q <= {valid_past_q[0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    data_past_q  <= {data_past_q[0], data_i};
    flips_past_q <= {flips_past_q[0], flips_i};
  end

  // Checked relations
  logic [BANK_DATA_W-1:0] sent_data;
  logic [1:0] sent_flips;
  logic latency_right;
  logic clean_right;
  logic single_right;
  logic double_right;

  assign sent_data = data_past_q[STAGES-1];
  assign sent_flips = flips_past_q[STAGES-1];

  assign latency_right = valid_o == valid_past_q[STAGES-1];
  assign clean_right = !(valid_o && sent_flips == 2'd0)
      || (data_o == sent_data && !corrected_o && !uncorrectable_o && syndrome_o == '0);
  assign single_right = !(valid_o && sent_flips == 2'd1)
      || (data_o == sent_data && corrected_o && !uncorrectable_o);
  assign double_right = !(valid_o && sent_flips == 2'd2) || (uncorrectable_o && !corrected_o);

  // Proved properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_latency : assert (latency_right);
      p_clean : assert (clean_right);
      p_single : assert (single_right);
      p_double : assert (double_right);
    end
  end

`ifdef FORMAL
  // Reset at the start
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // The syndrome of the flipped word is assumed equal to that of the flips
  // alone. Bitwuzla cannot cancel the encoder and decoder XOR trees under a
  // flip at a free position, while abc pdr proves this relation for any data
  // and any mask in the linear task, so we prove it there and assume it here.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (flips_legal);
    assume (linear_right);
  end

  // Reachability
  logic [STAGES-1:0] check_bit_past_q;

  always_ff @(posedge clk_i) begin
    check_bit_past_q <= {check_bit_past_q[0], 32'(bit_a_i) >= BANK_DATA_W};
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      c_clean : cover (valid_o && sent_flips == 2'd0 && data_o != '0);
      c_check_flipped_data : cover (valid_o && corrected_o && data_o != '0);
      c_data_corrected : cover (valid_o && corrected_o && !check_bit_past_q[STAGES-1]);
      c_check_corrected : cover (valid_o && corrected_o && check_bit_past_q[STAGES-1]);
      c_uncorrectable : cover (valid_o && uncorrectable_o);
      c_back_to_back : cover (valid_o && u_decode.syndrome_valid_q && valid_past_q[0]);
    end
  end
`else
  // Testbench rule
  m_flips_legal :
  assume property (@(posedge clk_i) disable iff (!rst_ni) flips_legal);

  // Properties
  p_linear_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) linear_right);

  p_latency_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == valid_past_q[STAGES-1]);

  p_clean_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && sent_flips == 2'd0
      |-> data_o == sent_data && !corrected_o && !uncorrectable_o && syndrome_o == '0);

  p_single_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && sent_flips == 2'd1 |-> data_o == sent_data && corrected_o && !uncorrectable_o);

  p_double_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && sent_flips == 2'd2 |-> uncorrectable_o && !corrected_o);
`endif

endmodule
