// Property checkers bound into the units

bind vt_cfg vt_cfg_check u_cfg_check (
    .*,
    .commit_i (cfg_o.commit),
    .restore_i(cfg_o.restore)
);

bind vt_evt vt_evt_check u_evt_check (
    .*,
    .msg_queue_full_i(u_msg.queue_full),
    .rec_queue_full_i(u_rec.queue_full)
);

bind vt_time vt_time_check u_time_check (
    .*,
    .carry_i(wrap_q)
);

bind vt_tmr_cell vt_tmr_cell_check #(
    .Width     (Width),
    .ResetValue(ResetValue)
) u_cell_check (
    .*
);

bind vt_img_word vt_img_word_check #(
    .Width      (Width),
    .ResetValue (ResetValue),
    .DefinedBits(DefinedBits),
    .Copies     (Copies)
) u_word_check (
    .*
);
