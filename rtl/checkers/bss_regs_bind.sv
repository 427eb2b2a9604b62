// Binds the register checker into bss_regs.
bind bss_regs bss_regs_checker u_bss_regs_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apb_psel             (apb_psel),
    .apb_penable          (apb_penable),
    .apb_pwrite           (apb_pwrite),
    .apb_paddr            (apb_paddr),
    .apb_pready           (apb_pready),
    .apb_pslverr          (apb_pslverr),
    .init_done            (init_done),
    .rcf_rgs_active_bank  (rcf_rgs_active_bank),
    .rcf_rgs_shadow_locked(rcf_rgs_shadow_locked),
    .rgs_rcf_commit       (rgs_rcf_commit),
    .rgs_all_bank_cfg     (rgs_all_bank_cfg),
    .rgs_cls_tcam_valid   (rgs_cls_tcam_access.valid),
    .rgs_cls_tag_valid    (rgs_cls_tag_access.valid),
    .rgs_evt_pop          (rgs_evt_pop),
    .rgs_evt_clear_lost   (rgs_evt_clear_lost),
    .irq                  (irq)
);
