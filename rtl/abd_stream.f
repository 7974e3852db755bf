+incdir+rtl
rtl/common/abd_ram_1r1w.v
rtl/stream/abd_stream_tx.v
rtl/stream/abd_stream_rx.v
rtl/stream/abd_stream.v
