[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D MUTANT --top mdc_wdb_formal mdc_pkg.sv mdc_wdb_if.sv fakeram7_64x256_watch.sv fakeregfile_64x64_watch.sv mdc_ram_1p.sv mdc_ram_1r1w.sv mdc_ram_1r1w_sva.sv mdc_wdb.sv mdc_wdb_mutant.sv mdc_wdb_props.sv mdc_wdb_formal.sv
chformal -assert -cover -remove t:$check a:src=mdc_wdb_props.sv* %i
prep -top mdc_wdb_formal

[files]
rtl/mdc_pkg.sv
rtl/if/mdc_wdb_if.sv
dv/formal/fakeram7_64x256_watch.sv
dv/formal/fakeregfile_64x64_watch.sv
rtl/common/mdc_ram_1p.sv
rtl/common/mdc_ram_1r1w.sv
rtl/sva/mdc_ram_1r1w_sva.sv
rtl/subch/mdc_wdb.sv
dv/formal/mdc_wdb_props.sv
dv/formal/mdc_wdb_formal.sv
