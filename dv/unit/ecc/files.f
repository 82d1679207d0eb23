rtl/mdc_pkg.sv
rtl/subch/mdc_gf_pkg.sv
rtl/subch/mdc_ecc_enc.sv
rtl/subch/mdc_ecc_dec.sv
dv/unit/ecc/tb_ecc.sv
rtl/sva/mdc_ecc_dec_sva.sv
