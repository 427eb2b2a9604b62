// Binds the tag-table checker into bss_tag_table.
bind bss_tag_table bss_tag_table_checker #(
    .NUM_MACROS    (NumMacros),
    .NUM_REQUESTERS(NumRequesters)
) u_bss_tag_table_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .init_done_q       (init_done_q),
    .active_bank       (active_bank),
    .lookup_valid_c2   (lookup_valid_c2),
    .lookup_hit        (lookup_hit),
    .access_hit        (access_hit),
    .access            (rgs_cls_tag_access),
    .macro_request     (macro_request),
    .macro_write       (macro_write),
    .macro_address     (macro_address),
    .macro_write_data  (macro_write_data),
    .entry_c3          (entry_c3),
    .corrected_c3      (corrected_c3),
    .uncorrectable_c3  (uncorrectable_c3),
    .read_uncorrectable(cls_rgs_tag_uncorrectable),
    .read_corrected    (read_corrected),
    .read_tag          (read_tag)
);
