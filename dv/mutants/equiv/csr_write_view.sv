// The eAxC write flag where the answer can read it, for the M62 proof

module csr_write_view (
    input  logic flag_i,
    input  logic readable_i,
    (* keep *) output logic seen_o
);
  assign seen_o = flag_i && readable_i;
endmodule

bind bby_csr csr_write_view u_fault_view (
    .flag_i    (eaxc_write_q),
    .readable_i(state_q == APB_HOLD || state_q == APB_RESPOND),
    .seen_o    ()
);
