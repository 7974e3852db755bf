+incdir+rtl
rtl/common/abd_sync.v
rtl/link/abd_sideband_crc8.v
rtl/link/abd_sideband_tx.v
rtl/link/abd_sideband_rx.v
rtl/link/abd_sideband.v
rtl/link/abd_ltsm_map.v
rtl/link/abd_ltsm_request.v
rtl/link/abd_ltsm.v
rtl/link/abd_link.v
