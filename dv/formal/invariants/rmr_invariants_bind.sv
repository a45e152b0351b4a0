// Binds the register invariant checker into every instance of rmr_rat.
bind rmr_rat rmr_invariants #(
    .Cfg(Cfg)
) u_invariants (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .decode_valid_i  (decode_valid_i),
    .decode_ready_o  (decode_ready_o),
    .decode_req_i    (decode_req_i),
    .dispatch_valid_o(dispatch_valid_o),
    .dispatch_ready_i(dispatch_ready_i),
    .dispatch_rsp_o  (dispatch_rsp_o),
    .resolve_valid_i (resolve_valid_i),
    .resolve_ready_o (resolve_ready_o),
    .resolve_req_i   (resolve_req_i),
    .commit_valid_i  (commit_valid_i),
    .commit_ready_o  (commit_ready_o),
    .commit_req_i    (commit_req_i),
    .flush_valid_i   (flush_valid_i),
    .flush_ready_o   (flush_ready_o),
    .flush_req_i     (flush_req_i),
    .status_o        (status_o)
);
