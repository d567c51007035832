+incdir+rtl/include
rtl/kvr_sync.v
rtl/kvr_rst_sync.v
rtl/kvr_div.v
rtl/kvr_regfile.v
rtl/kvr_event_count.v
rtl/kvr_dpwm_channel.v
rtl/kvr_dpwm.v
rtl/kvr_vloop.v
rtl/kvr_link_crc.v
rtl/kvr_link_tx.v
rtl/kvr_link_rx.v
rtl/kvr_link_ring.v
rtl/kvr_link.v
rtl/kvr_enum_entropy.v
rtl/kvr_enum_start.v
rtl/kvr_enum_hear.v
rtl/kvr_enum_commit.v
rtl/kvr_enum_run.v
rtl/kvr_enum_join.v
rtl/kvr_enum_fault.v
rtl/kvr_enum.v
rtl/kvr_lock_follow.v
rtl/kvr_lock_comp.v
rtl/kvr_lock_fallback.v
rtl/kvr_lock_data.v
rtl/kvr_lock_mark.v
rtl/kvr_lock.v
rtl/kvr_share_shed.v
rtl/kvr_share_avg.v
rtl/kvr_share.v
rtl/kvr_seq_meas.v
rtl/kvr_seq_rank.v
rtl/kvr_seq_cost.v
rtl/kvr_seq_search.v
rtl/kvr_seq_shed.v
rtl/kvr_seq_median.v
rtl/kvr_seq_table.v
rtl/kvr_seq_walk.v
rtl/kvr_seq_result.v
rtl/kvr_seq.v
rtl/kvr_regs.v
rtl/kvr_prot.v
rtl/kvr_top.v
