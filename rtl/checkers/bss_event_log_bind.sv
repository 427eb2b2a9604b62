// Binds the event log checker into bss_event_log.
bind bss_event_log bss_event_log_checker u_bss_event_log_checker (
    .clk               (clk),
    .rst_n             (rst_unit_n),
    .rgs_evt_clear_lost(rgs_evt_clear_lost),
    .evt_rgs_head      (evt_rgs_head),
    .evt_rgs_level     (evt_rgs_level),
    .evt_rgs_lost      (evt_rgs_lost)
);
