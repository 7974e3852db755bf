+incdir+rtl
rtl/common/abd_ram_sp.v
rtl/common/abd_ram_1r1w.v
rtl/common/abd_sync.v
rtl/common/abd_fifo.v
rtl/lane/abd_lane_tx.v
rtl/lane/abd_lane_tx_lane.v
rtl/lane/abd_lane_tx_map.v
rtl/lane/abd_deskew.v
rtl/lane/abd_lane_rx.v
rtl/lane/abd_lane_rx_lane.v
rtl/lane/abd_lane_rx_unmap.v
