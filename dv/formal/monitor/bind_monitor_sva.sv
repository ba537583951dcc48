// Attaches the ownership checkers to the monitoring block and to each of its slots.
bind mzg_monitor mzg_monitor_sva u_own_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .merge_i     (bus_state_q == BUS_MERGE),
    .host_read_i (host_read),
    .window_i    (window_q),
    .host_req_i  (host_req),
    .begin_read_i(begin_read),
    .play_read_i (play_read),
    .play_addr_i (play_addr)
);

bind mzg_monitor_slot mzg_monitor_slot_sva u_own_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .state_i      (state_q),
    .step_i       (step_q),
    .count_i      (count_q),
    .play_mode_i  (play_mode_i),
    .arm_i        (arm_i),
    .play_arm_i   (play_arm_i),
    .host_req_i   (host_req_i),
    .host_write_i (host_write_i),
    .host_addr_i  (host_addr_i),
    .play_addr_i  (play_addr_i),
    .host_use_i   (host_use),
    .capture_use_i(capture_use),
    .play_use_i   (play_use),
    .starting_i   (starting),
    .ram_en_i     (ram_en),
    .ram_we_i     (ram_we),
    .ram_addr_i   (ram_addr)
);
