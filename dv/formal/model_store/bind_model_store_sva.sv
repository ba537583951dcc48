// Attaches the model store checker to every model store of a simulation.
bind mzg_model_store mzg_model_store_sva #(
    .CFG(CFG)
) u_model_store_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .orbit_len_i     (timing_i.orbit_len),
    .rbus_req_i      (rbus_req_i),
    .rbus_rsp_i      (rbus_rsp_o),
    .xing_enter_i    (xing_enter_i),
    .xing_tag_i      (xing_tag_i),
    .bank_sel_i      (bank_sel_o),
    .bank_valid_i    (bank_valid_o),
    .node_feature_i  (node_feature_o),
    .node_threshold_i(node_threshold_o),
    .leaf_i          (leaf_o),
    .wp_i            (wp_o),
    .swap_fired_i    (swap_fired_o),
    .fire_i          (fire),
    .active_i        (active_q),
    .pending_i       (pending_q),
    .target_i        (target_q),
    .check_busy_i    (check_busy_q),
    .sealed_i        (sealed_q),
    .drain_i         (drain_q),
    .watch_bit_i     ('0)
);
