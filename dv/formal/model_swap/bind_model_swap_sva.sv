// Attaches the model swap checker to every model swap unit of a simulation.
bind mzg_model_swap mzg_model_swap_sva u_model_swap_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .orbit_len_i     (timing_i.orbit_len),
    .rbus_req_i      (rbus_req_i),
    .rbus_rsp_i      (rbus_rsp_o),
    .store_req_i     (store_req_o),
    .store_rsp_i     (store_rsp_i),
    .xing_enter_i    (xing_enter_i),
    .xing_tag_i      (xing_tag_i),
    .swap_ready_i    (swap_ready_i),
    .cancel_ready_i  (cancel_ready_i),
    .pending_target_i(pending_target_i),
    .swap_arm_i      (swap_arm_o),
    .swap_cancel_i   (swap_cancel_o),
    .swap_target_i   (swap_target_o)
);
