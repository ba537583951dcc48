// Attaches the sorter checker to every sorter of a simulation, watching engine 0's first seed.
bind mzg_sorter mzg_sorter_sva #(
    .CFG(CFG)
) u_sorter_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush_i    (timing_i.flush),
    .score_i    (score_i),
    .wp_mask_i  (crossing_select.wp_mask),
    .slots_i    (crossing_select.slots),
    .sorted_i   (sorted_o),
    .watch_eta_i(score_i[0].eta),
    .watch_phi_i(score_i[0].phi),
    .watch_et3_i(score_i[0].et3)
);
