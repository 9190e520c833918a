// Checker binds for the Cholesky engine.
bind kt_chol kt_chol_chk u_chol_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (req.valid),
    .req_ready  (req.ready),
    .req_slot   (req.slot),
    .req_row    (req.row),
    .req_last   (req.last),
    .req_layers (req.info.flags.layers),
    .load_row   (load_row),
    .rsp_valid  (rsp.valid),
    .rsp_ready  (rsp.ready),
    .rsp_slot   (rsp.slot),
    .rsp_row    (rsp.row),
    .rsp_last   (rsp.last),
    .rsp_loaded (rsp.info.loaded),
    .rsp_failed (rsp.info.failed),
    .rsp_inv_exp(rsp.info.inv_exp)
);
