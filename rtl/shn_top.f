rtl/shn_pkg.sv
rtl/sf/shn_sf_pkg.sv
rtl/if/shn_req_if.sv
rtl/if/shn_rspin_if.sv
rtl/if/shn_datin_if.sv
rtl/if/shn_look_if.sv
rtl/if/shn_busy_if.sv
rtl/if/shn_act_if.sv
rtl/if/shn_snpjob_if.sv
rtl/if/shn_vic_if.sv
rtl/if/shn_snpdone_if.sv
rtl/if/shn_mrd_if.sv
rtl/if/shn_mwr_if.sv
rtl/if/shn_dbw_if.sv
rtl/if/shn_dbr_if.sv
rtl/if/shn_dbctl_if.sv
rtl/if/shn_fmp_if.sv
rtl/if/shn_rty_if.sv
rtl/if/shn_amo_if.sv
rtl/if/shn_io_if.sv
rtl/if/shn_stash_if.sv
rtl/common/shn_ram_1p.sv
rtl/common/shn_ram_1r1w.sv
rtl/common/shn_secded_enc.sv
rtl/common/shn_secded_dec.sv
rtl/common/shn_fifo.sv
rtl/common/shn_first_set.sv
rtl/common/shn_onehot_enc.sv
rtl/common/shn_tree_sum.sv
rtl/common/shn_rr_arb.sv
rtl/common/shn_err_pick.sv
rtl/rx/shn_wrr_arb.sv
rtl/rx/shn_req_buf.sv
rtl/rx/shn_rx.sv
rtl/rty/shn_rty.sv
rtl/trk/shn_trk_admit.sv
rtl/trk/shn_trk_occ.sv
rtl/trk/shn_trk_cam.sv
rtl/trk/shn_trk_entry.sv
rtl/trk/shn_trk_seq.sv
rtl/trk/shn_trk_out.sv
rtl/trk/shn_trk_stash.sv
rtl/trk/shn_trk.sv
rtl/sf/shn_plru16.sv
rtl/sf/shn_sf_row_dec.sv
rtl/sf/shn_sf_row_enc.sv
rtl/sf/shn_sf_match.sv
rtl/sf/shn_sf_bank.sv
rtl/sf/shn_sf_init.sv
rtl/sf/shn_sf_set_walk.sv
rtl/sf/shn_sf_walk.sv
rtl/sf/shn_sf_maint_pick.sv
rtl/sf/shn_sf_count.sv
rtl/sf/shn_sf_decide.sv
rtl/sf/shn_sf.sv
rtl/fmp/shn_fmp.sv
rtl/snp/shn_snp_lane.sv
rtl/snp/shn_snp_queue.sv
rtl/snp/shn_snp_collect.sv
rtl/snp/shn_snp_victim.sv
rtl/snp/shn_snp.sv
rtl/dbuf/shn_dbuf.sv
rtl/io/shn_io.sv
rtl/amo/shn_amo_alu.sv
rtl/amo/shn_amo.sv
rtl/mem/shn_mem_rd.sv
rtl/mem/shn_mem_wr.sv
rtl/mem/shn_wbb.sv
rtl/mem/shn_mem.sv
rtl/csr/shn_err_collect.sv
rtl/csr/shn_status.sv
rtl/csr/shn_csr.sv
rtl/shn_top.sv
