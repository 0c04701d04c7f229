rtl/lcw_pkg.sv
rtl/lcw_gate_pkg.sv
rtl/lcw_qr_pkg.sv
rtl/lcw_qr_weight.sv
rtl/lcw_qr_scale.sv
rtl/lcw_qr_pivot.sv
rtl/lcw_qr_proj.sv
rtl/lcw_qr.sv
rtl/lcw_ram_1r1w.sv
rtl/lcw_ram_1p.sv
rtl/lcw_clock_gate.sv
rtl/lcw_sb_fifo.sv
rtl/lcw_rmul.sv
rtl/lcw_lane_pos.sv
rtl/lcw_top_rank.sv
rtl/lcw_top_slot_map.sv
rtl/lcw_top.sv
rtl/lcw_lower.sv
rtl/lcw_regs_queue.sv
rtl/lcw_regs.sv
rtl/lcw_ctrl.sv
rtl/lcw_llr_scale.sv
rtl/lcw_llr_min.sv
rtl/lcw_llr_comb.sv
rtl/lcw_llr_search.sv
rtl/lcw_llr_prior.sv
rtl/lcw_llr.sv
rtl/lcw_pack.sv
rtl/lcw_chyp_pkg.sv
rtl/lcw_chyp_delay.sv
rtl/lcw_chyp_apr_delay.sv
rtl/lcw_chyp_list.sv
rtl/lcw_chyp_flip.sv
rtl/lcw_chyp_group.sv
rtl/lcw_chyp_redetect.sv
rtl/lcw_chyp_decide.sv
rtl/lcw_chyp.sv
rtl/lcw_align_match.sv
rtl/lcw_align_tags.sv
rtl/lcw_align_rx.sv
rtl/lcw_align_ch.sv
rtl/lcw_align_apr.sv
rtl/lcw_align.sv
rtl/lcw_rot_buf.sv
rtl/lcw_rot_apr.sv
rtl/lcw_rot.sv
rtl/lcw_top_mimo.sv
