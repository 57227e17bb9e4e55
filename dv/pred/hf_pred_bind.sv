`include "hf_exit_mon.sv"

bind hf_tage hf_tage_mon u_tage_mon (.*);
bind hf_btb hf_btb_mon u_btb_mon (.*);
bind hf_ubtb hf_ubtb_mon u_ubtb_mon (.*);
bind hf_ras hf_ras_mon u_ras_mon (.*);
bind hf_bpu hf_train_mon u_train_mon (
    .clk(clk),
    .rst_n(rst_n),
    .f2_valid(f2_valid),
    .f2_ptr(f2_ptr),
    .init_busy(init_busy)
);
bind hf_tage_sc hf_sc_mon u_sc_mon (.*);
bind hf_tage_loop hf_loop_mon u_loop_mon (.*);
`ifdef HF_BUILD_E
// without ITTAGE the exit targets of F2 are checked against the BTB slot and the return stack
bind hf_bpu_pred hf_exit_mon u_exit_mon (
    .clk(clk),
    .rst_n(rst_n),
    .f2_valid(f2_valid),
    .f2_ptr(f2_ptr),
    .f2_pc(f2_pc),
    .f2_end(f2_end),
    .f2_taken(f2_taken),
    .f2_target(f2_target),
    .f2_cfi(f2_cfi),
    .ras_top(ras_top),
    .ras_live(ras_live)
);
`else
// the ITTAGE result is final in the F2 logic, where the BTB target stands in for a missing provider
bind hf_bpu_pred hf_ittage_mon u_ittage_mon (
    .clk(clk),
    .rst_n(rst_n),
    .sweep_valid(sweeping),
    .req_valid(itt_req_valid),
    .req_pc(itt_req_pc),
    .req_folds(itt_folds),
    .resp_base({itt_base, 1'b0}),
    .resp_hit(itt_hit),
    .resp_target(itt_target),
    .resp_meta(itt_meta),
    .upd_valid(itt_upd_valid),
    .upd_target(tr_target),
    .upd_meta(tr_itt_meta)
);
`endif
