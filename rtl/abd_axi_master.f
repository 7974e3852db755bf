+incdir+rtl
rtl/common/abd_fifo.v
rtl/common/abd_ram_1r1w.v
rtl/common/abd_ram_sp.v
rtl/axi/abd_axi_master_reqq.v
rtl/axi/abd_axi_master_wbuf.v
rtl/axi/abd_axi_master_idq.v
rtl/axi/abd_axi_master_w.v
rtl/axi/abd_axi_master_r.v
rtl/axi/abd_axi_master_rsp.v
rtl/axi/abd_axi_master.v
