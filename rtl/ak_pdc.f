-f rtl/common.f
+incdir+rtl/front
rtl/lrx/ak_lrx_align.v
rtl/lrx/ak_lrx_frame.v
rtl/lrx/ak_lrx_fifo.v
rtl/lrx/ak_lrx.v
rtl/front/ak_prs.v
rtl/front/ak_clu.v
rtl/front/ak_link.v
rtl/mon/ak_mon_mask.v
rtl/mon/ak_mon_hmap_bank.v
rtl/mon/ak_mon_hmap.v
rtl/mon/ak_mon.v
rtl/mrg/ak_mrg_link.v
rtl/mrg/ak_mrg_oldest.v
rtl/mrg/ak_mrg.v
rtl/mid/ak_xlt.v
rtl/mid/ak_com_div.v
rtl/mid/ak_com.v
rtl/wr/ak_wr_queue.v
rtl/wr/ak_wr_free.v
rtl/wr/ak_wr_late.v
rtl/wr/ak_wr_desc.v
rtl/wr/ak_wr_cache.v
rtl/wr/ak_wr_log.v
rtl/wr/ak_wr.v
rtl/store/ak_sto_arb.v
rtl/store/ak_sto.v
rtl/store/ak_zrd_fifo.v
rtl/store/ak_zrd.v
rtl/l1/ak_l1_queue.v
rtl/l1/ak_l1_expiry.v
rtl/l1/ak_l1_reader.v
rtl/l1/ak_l1.v
rtl/csr/ak_csr_counter.v
rtl/csr/ak_csr_sum.v
rtl/csr/ak_csr_cnt.v
rtl/csr/ak_csr_errlog.v
rtl/csr/ak_csr_cfg.v
rtl/csr/ak_csr_resync.v
rtl/csr/ak_csr_apb.v
rtl/csr/ak_csr.v
rtl/top/ak_pdc.v
