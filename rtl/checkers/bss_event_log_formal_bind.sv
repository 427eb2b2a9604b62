// Binds the formal event log checker into bss_event_log.
bind bss_event_log bss_event_log_formal_checker u_bss_event_log_formal_checker (
    .clk               (clk),
    .rst_n             (rst_unit_n),
    .all_evt_error     (all_evt_error),
    .rgs_evt_pop       (rgs_evt_pop),
    .rgs_evt_clear_lost(rgs_evt_clear_lost),
    .evt_rgs_head      (evt_rgs_head),
    .evt_rgs_level     (evt_rgs_level),
    .evt_rgs_lost      (evt_rgs_lost)
);
