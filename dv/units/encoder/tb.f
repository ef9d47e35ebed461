rtl/cfec_pkg.sv
rtl/cfec_tables_pkg.sv
rtl/cfec_fifo.sv
rtl/cfec_crc.sv
rtl/cfec_enc_load.sv
rtl/cfec_enc_info.sv
rtl/cfec_enc_place.sv
rtl/cfec_enc_transform.sv
rtl/cfec_enc_ratematch.sv
rtl/cfec_encoder.sv
dv/units/encoder/tb.sv
