rtl/agd_pkg.sv
rtl/agd_sync.sv
rtl/agd_rst_sync.sv
rtl/agd_ram_1p.sv
rtl/agd_ram_1r1w.sv
rtl/agd_fifo.sv
rtl/agd_skid.sv
rtl/agd_crc_core.sv
rtl/agd_crc_gen.sv
rtl/agd_crc_chk.sv
rtl/agd_scrambler.sv
rtl/agd_prbs_chk.sv
rtl/agd_replay_buf.sv
rtl/agd_replay_tx.sv
rtl/agd_replay_rx.sv
rtl/agd_replay.sv
rtl/agd_sideband.sv
rtl/agd_link_mgr_lanes.sv
rtl/agd_link_mgr_tx.sv
rtl/agd_link_mgr_rx.sv
rtl/agd_link_mgr.sv
rtl/agd_lane_map.sv
rtl/agd_lane_dist.sv
rtl/agd_deskew_lane.sv
rtl/agd_deskew.sv
rtl/agd_unpacker_route.sv
rtl/agd_unpacker_asm.sv
rtl/agd_unpacker_rxbuf.sv
rtl/agd_unpacker.sv
rtl/agd_credit.sv
rtl/agd_packer_queue.sv
rtl/agd_packer_alloc.sv
rtl/agd_packer_xbar.sv
rtl/agd_packer.sv
rtl/agd_str_port.sv
rtl/agd_coh_port.sv
rtl/agd_regs_count.sv
rtl/agd_regs_log.sv
rtl/agd_regs.sv
rtl/agd_axi_mgr_tags.sv
rtl/agd_axi_mgr_rsp.sv
rtl/agd_axi_mgr.sv
rtl/agd_axi_sub_first.sv
rtl/agd_axi_sub_tags.sv
rtl/agd_axi_sub_order.sv
rtl/agd_axi_sub_rd.sv
rtl/agd_axi_sub_wdata.sv
rtl/agd_axi_sub_wresp.sv
rtl/agd_axi_sub.sv
rtl/agd_reconfig.sv
rtl/agd_remote.sv
rtl/agd_status.sv
rtl/agd_adapter.sv
