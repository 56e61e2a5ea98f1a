+define+CPD_N=1
rtl/cpd_pkg.sv
rtl/common/cpd_tile_1r1w_model.sv
rtl/common/cpd_tile_1rw_model.sv
rtl/common/fakeram7_2048x39.sv
rtl/common/fakeram7_256x32.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/fakeregfile_64x64.sv
rtl/common/cpd_async_fifo.sv
rtl/common/cpd_gray_sync.sv
rtl/common/cpd_group_time.sv
rtl/common/cpd_pipe.sv
rtl/common/cpd_ram_1r1w.sv
rtl/common/cpd_ram_1r1w_2clk.sv
rtl/common/cpd_ram_1rw.sv
rtl/common/cpd_ram_tile_grid.sv
rtl/common/cpd_rst_level.sv
rtl/common/cpd_rst_sync.sv
rtl/common/cpd_sync_bits.sv
rtl/common/cpd_trace16.sv
rtl/rxline/cpd_clk_activity.sv
rtl/rxline/cpd_line_sts_cdc.sv
rtl/rxline/cpd_rx_framer.sv
rtl/rxline/cpd_rx_soh.sv
rtl/hopp/cpd_hopp.sv
rtl/hopp/cpd_hopp_pos.sv
rtl/hopp/cpd_hopp_rx.sv
rtl/hopp/cpd_hopp_tx.sv
rtl/hopath/cpd_ho_pohgen.sv
rtl/hopath/cpd_ho_pohmon.sv
rtl/hopath/cpd_ho_trace_tbl.sv
rtl/hopath/cpd_msp_sel.sv
rtl/hopath/cpd_vc4_xc.sv
rtl/hopath/cpd_vc4_xc_group.sv
rtl/mapper/cpd_mapper.sv
rtl/mapper/cpd_mapper_group.sv
rtl/mapper/cpd_mapper_c3_poh.sv
rtl/mapper/cpd_mapper_c3_locate.sv
rtl/mapper/cpd_mapper_c3_state.sv
rtl/mapper/cpd_mapper_c3.sv
rtl/mapper/cpd_mapper_builder.sv
rtl/mapper/cpd_mapper_ingress.sv
rtl/mapper/cpd_mapper_locate.sv
rtl/mapper/cpd_mapper_sel.sv
rtl/mapper/cpd_mapper_tables.sv
rtl/lorx/cpd_lo_mon.sv
rtl/lorx/cpd_lo_ptr.sv
rtl/lorx/cpd_lo_host.sv
rtl/lorx/cpd_lo_rx.sv
rtl/lorx/cpd_lo_track.sv
rtl/lorx/cpd_lo_tu3_place.sv
rtl/lorx/cpd_lo_tu3_locate.sv
rtl/lorx/cpd_lo_tu3_entry.sv
rtl/lorx/cpd_lo_tu3.sv
rtl/lorx/cpd_lo_tug3_store.sv
rtl/lorx/cpd_lo_vc3_j1.sv
rtl/lorx/cpd_lo_vc3_mon.sv
rtl/lorx/cpd_lo_vc3_pub.sv
rtl/lorx/cpd_lo_vc3.sv
rtl/vc12xc/cpd_grp_bank.sv
rtl/vc12xc/cpd_grp_sncp.sv
rtl/vc12xc/cpd_grp_tables.sv
rtl/vc12xc/cpd_grp_views.sv
rtl/vc12xc/cpd_sncp_sel.sv
rtl/vc12xc/cpd_vc12_xc_banks.sv
rtl/vc12xc/cpd_vc12_xc.sv
rtl/desync/cpd_desync.sv
rtl/desync/cpd_desync_destuff.sv
rtl/desync/cpd_desync_egress.sv
rtl/desync/cpd_desync_loop.sv
rtl/desync/cpd_desync_c3_credit.sv
rtl/desync/cpd_desync_c3.sv
rtl/desync/cpd_desync_gissue.sv
rtl/desync/cpd_desync_gloop.sv
rtl/desync/cpd_desync_group.sv
rtl/txsoh/cpd_tx_soh.sv
rtl/txsoh/cpd_tx_timing.sv
rtl/host/cpd_cfg_cdc.sv
rtl/host/cpd_host.sv
rtl/host/cpd_host_alarm.sv
rtl/host/cpd_host_j1.sv
rtl/host/cpd_host_rxsec.sv
rtl/host/cpd_host_cfg.sv
rtl/host/cpd_host_counters.sv
rtl/host/cpd_host_dcc_fifo.sv
rtl/host/cpd_host_vc3_pend.sv
rtl/cpd_top.sv
