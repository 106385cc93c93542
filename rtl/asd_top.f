rtl/asd_pkg.sv
rtl/asd_qr_pkg.sv
rtl/asd_pe_pkg.sv
rtl/asd_chan_fetch.sv
rtl/asd_chan_fetch_asm.sv
rtl/asd_chan_store.sv
rtl/asd_const_table.sv
rtl/asd_dispatch.sv
rtl/asd_dispatch_queue.sv
rtl/asd_egress.sv
rtl/asd_egress_fifo.sv
rtl/asd_fifo.sv
rtl/asd_llr_lane.sv
rtl/asd_llr.sv
rtl/asd_pe.sv
rtl/asd_pe_array.sv
rtl/asd_pe_context.sv
rtl/asd_pe_enum.sv
rtl/asd_pe_gray_mult.sv
rtl/asd_pe_job_store.sv
rtl/asd_pe_kbest.sv
rtl/asd_pe_leafset_shared.sv
rtl/asd_pe_leafset_axis.sv
rtl/asd_pe_leafset_sum.sv
rtl/asd_pe_leafset.sv
rtl/asd_pe_leaf_merge.sv
rtl/asd_pe_leaf_metric.sv
rtl/asd_pe_leaf_radius.sv
rtl/asd_pe_leaf.sv
rtl/asd_pe_nodes.sv
rtl/asd_pe_points.sv
rtl/asd_pe_psum.sv
rtl/asd_pe_radius.sv
rtl/asd_pe_result.sv
rtl/asd_pe_s1.sv
rtl/asd_pe_s2.sv
rtl/asd_pe_s3.sv
rtl/asd_pe_s4.sv
rtl/asd_pe_slicer.sv
rtl/asd_pe_square.sv
rtl/asd_pe_step.sv
rtl/asd_qr.sv
rtl/asd_qr_array.sv
rtl/asd_qr_bank.sv
rtl/asd_qr_buffer.sv
rtl/asd_qr_fifo_level.sv
rtl/asd_qr_fifo_meta.sv
rtl/asd_qr_deskew.sv
rtl/asd_qr_diag.sv
rtl/asd_qr_feed.sv
rtl/asd_qr_level.sv
rtl/asd_qr_noise.sv
rtl/asd_qr_norm.sv
rtl/asd_qr_out.sv
rtl/asd_qr_rank.sv
rtl/asd_qr_rot.sv
rtl/asd_qr_sort.sv
rtl/asd_ram_1p.sv
rtl/asd_ram_1r1w.sv
rtl/asd_re_bank.sv
rtl/asd_re_records.sv
rtl/asd_re_ingest.sv
rtl/asd_regs.sv
rtl/asd_rotate_mac_row.sv
rtl/asd_rotate_mac.sv
rtl/asd_rotate_group.sv
rtl/asd_rotate.sv
rtl/asd_rst_sync.sv
rtl/asd_port_gate.sv
rtl/asd_timing.sv
rtl/asd_timing_cut.sv
rtl/asd_timing_strobe.sv
rtl/asd_timing_channel.sv
rtl/asd_timing_table.sv
rtl/asd_timing_slot.sv
rtl/asd_top.sv
rtl/chk/asd_chan_fetch_chk.sv
rtl/chk/asd_chan_store_chk.sv
rtl/chk/asd_dispatch_chk.sv
rtl/chk/asd_dispatch_queue_chk.sv
rtl/chk/asd_egress_chk.sv
rtl/chk/asd_egress_fifo_chk.sv
rtl/chk/asd_fifo_chk.sv
rtl/chk/asd_llr_chk.sv
rtl/chk/asd_pe_array_chk.sv
rtl/chk/asd_pe_chk.sv
rtl/chk/asd_qr_chk.sv
rtl/chk/asd_re_ingest_chk.sv
rtl/chk/asd_re_records_chk.sv
rtl/chk/asd_regs_chk.sv
rtl/chk/asd_rotate_chk.sv
rtl/chk/asd_timing_chk.sv
dv/bind/asd_chan_fetch_bind.sv
dv/bind/asd_chan_store_bind.sv
dv/bind/asd_dispatch_bind.sv
dv/bind/asd_dispatch_queue_bind.sv
dv/bind/asd_egress_bind.sv
dv/bind/asd_egress_fifo_bind.sv
dv/bind/asd_fifo_bind.sv
dv/bind/asd_llr_bind.sv
dv/bind/asd_pe_array_bind.sv
dv/bind/asd_pe_bind.sv
dv/bind/asd_qr_bind.sv
dv/bind/asd_re_ingest_bind.sv
dv/bind/asd_re_records_bind.sv
dv/bind/asd_regs_bind.sv
dv/bind/asd_rotate_bind.sv
dv/bind/asd_timing_bind.sv
