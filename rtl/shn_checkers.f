rtl/common/shn_fifo_checker.sv
rtl/common/shn_fifo_order_checker.sv
rtl/common/shn_rr_arb_checker.sv
rtl/rx/shn_req_buf_checker.sv
rtl/rx/shn_rx_checker.sv
rtl/rx/shn_wrr_arb_checker.sv
rtl/rty/shn_rty_queue_checker.sv
rtl/rty/shn_rty_checker.sv
rtl/trk/shn_trk_checker.sv
rtl/trk/shn_trk_cam_checker.sv
rtl/sf/shn_sf_checker.sv
rtl/sf/shn_sf_decide_checker.sv
rtl/sf/shn_sf_decide_bind.sv
rtl/fmp/shn_fmp_checker.sv
rtl/fmp/shn_fmp_free_checker.sv
rtl/snp/shn_snp_checker.sv
rtl/dbuf/shn_dbuf_checker.sv
rtl/mem/shn_mem_checker.sv
rtl/csr/shn_csr_checker.sv
rtl/io/shn_io_checker.sv
rtl/amo/shn_amo_checker.sv
