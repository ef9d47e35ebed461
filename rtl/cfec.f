rtl/cfec_pkg.sv
rtl/cfec_tables_pkg.sv
rtl/cfec_codecon_tables_pkg.sv
rtl/cfec_codecon_pkg.sv
rtl/cfec_decision_pkg.sv
rtl/cfec_fifo.sv
rtl/cfec_ram_1p.sv
rtl/cfec_ram_1r1w.sv
rtl/cfec_regs.sv
rtl/cfec_irq.sv
rtl/cfec_dma_split.sv
rtl/cfec_dma_addr.sv
rtl/cfec_dma_buffer.sv
rtl/cfec_dma_rd.sv
rtl/cfec_dma_wr.sv
rtl/cfec_dma.sv
rtl/cfec_jobq_fetch.sv
rtl/cfec_jobq_result.sv
rtl/cfec_jobq_cpl.sv
rtl/cfec_jobq_table.sv
rtl/cfec_jobq.sv
rtl/cfec_dec_ctl_dispatch.sv
rtl/cfec_dec_ctl_release.sv
rtl/cfec_dec_ctl_retry.sv
rtl/cfec_dec_ctl.sv
rtl/cfec_chbuf.sv
rtl/cfec_ingress_stream.sv
rtl/cfec_ingress_map.sv
rtl/cfec_ingress_pipe.sv
rtl/cfec_ingress.sv
rtl/cfec_codecon_frozen.sv
rtl/cfec_codecon_walk.sv
rtl/cfec_codecon_enc.sv
rtl/cfec_codecon.sv
rtl/cfec_sorter.sv
rtl/cfec_flip_list.sv
rtl/cfec_leaf_order.sv
rtl/cfec_metric_sum.sv
rtl/cfec_metric.sv
rtl/cfec_tail.sv
rtl/cfec_array.sv
rtl/cfec_llr_mem.sv
rtl/cfec_psum.sv
rtl/cfec_decmem.sv
rtl/cfec_seq.sv
rtl/cfec_dec_core.sv
rtl/cfec_crc.sv
rtl/cfec_compact.sv
rtl/cfec_decision_extract.sv
rtl/cfec_decision_check.sv
rtl/cfec_decision_select.sv
rtl/cfec_decision_ctl.sv
rtl/cfec_decision.sv
rtl/cfec_enc_load.sv
rtl/cfec_enc_info.sv
rtl/cfec_enc_place.sv
rtl/cfec_enc_transform.sv
rtl/cfec_enc_ratematch.sv
rtl/cfec_encoder.sv
rtl/cfec_top.sv
