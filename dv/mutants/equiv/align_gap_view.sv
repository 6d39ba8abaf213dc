// The head gap flag where the strobe decision can read it, for the M53 proof

module align_gap_view (
    input  logic flag_i,
    input  logic readable_i,
    (* keep *) output logic seen_o
);
  assign seen_o = flag_i && readable_i;
endmodule

bind bby_align_stream align_gap_view u_fault_view (
    .flag_i    (head_gap_q),
    .readable_i(!empty_q),
    .seen_o    ()
);
