-f rtl/common.f
rtl/csr/ak_csr_counter.v
rtl/csr/ak_csr_sum.v
rtl/csr/ak_csr_cnt.v
rtl/csr/ak_csr_errlog.v
rtl/csr/ak_csr_cfg.v
rtl/csr/ak_csr_resync.v
rtl/csr/ak_csr_apb.v
rtl/csr/ak_csr.v
