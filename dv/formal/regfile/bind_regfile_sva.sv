// Attaches the register file checker to every register file of a simulation.
bind mzg_regfile mzg_regfile_sva u_regfile_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .paddr_i       (paddr_i),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .pready_i      (pready_o),
    .pslverr_i     (pslverr_o),
    .orbit_len_i   (orbit_len_o),
    .align_depth_i (align_depth_o),
    .lane_mask_i   (lane_mask_o),
    .seed_thr_i    (seed_thr_o),
    .noise_thr_i   (noise_thr_o),
    .ht_thr_i      (ht_thr_o),
    .wp_sel_i      (wp_sel_o),
    .status_i      (status_q),
    .status_event_i(status_event),
    .irq_enable_i  (irq_enable_q)
);
