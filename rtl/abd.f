+incdir+rtl
rtl/common/abd_ram_sp.v
rtl/common/abd_ram_1r1w.v
rtl/common/abd_sync.v
rtl/common/abd_fifo.v
rtl/lane/abd_lane_tx.v
rtl/lane/abd_deskew.v
rtl/lane/abd_lane_rx.v
rtl/link/abd_link.v
rtl/flit/abd_packer.v
rtl/flit/abd_replay.v
rtl/flit/abd_rxcheck.v
rtl/flit/abd_credit.v
rtl/axi/abd_axi_slave.v
rtl/axi/abd_axi_master.v
rtl/stream/abd_stream.v
rtl/stream/abd_det_tx.v
rtl/stream/abd_det_release.v
rtl/time/abd_time.v
rtl/regs/abd_regs.v
rtl/abd_top.v
