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
bind hf_ittage hf_ittage_mon u_ittage_mon (.*);
