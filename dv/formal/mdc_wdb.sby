[tasks]
bmc
bmc_turn
prove
bound
cover

[options]
bmc: mode bmc
bmc: depth 14
bmc_turn: mode bmc
bmc_turn: depth 14
prove: mode prove
bound: mode prove
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
bmc_turn: abc bmc3
prove: abc pdr
bound: abc pdr
cover: smtbmc yices

[script]
bmc: read_slang -D FORMAL --top mdc_wdb_formal mdc_pkg.sv mdc_wdb_if.sv fakeram7_64x256_watch.sv fakeregfile_64x64_watch.sv mdc_ram_1p.sv mdc_ram_1r1w.sv mdc_ram_1r1w_sva.sv mdc_wdb.sv mdc_wdb_props.sv mdc_wdb_formal.sv
bmc_turn: read_slang -D FORMAL -D SHORT_WAIT --top mdc_wdb_formal mdc_pkg.sv mdc_wdb_if.sv fakeram7_64x256_watch.sv fakeregfile_64x64_watch.sv mdc_ram_1p.sv mdc_ram_1r1w.sv mdc_ram_1r1w_sva.sv mdc_wdb.sv mdc_wdb_props.sv mdc_wdb_formal.sv
prove: read_slang -D FORMAL -D OWNERSHIP_ONLY --top mdc_wdb_formal mdc_pkg.sv mdc_wdb_if.sv fakeram7_64x256_watch.sv fakeregfile_64x64_watch.sv mdc_ram_1p.sv mdc_ram_1r1w.sv mdc_ram_1r1w_sva.sv mdc_wdb.sv mdc_wdb_props.sv mdc_wdb_formal.sv
bound: read_slang -D FORMAL -D OWNERSHIP_ONLY -D ADMISSION_BOUND --top mdc_wdb_formal mdc_pkg.sv mdc_wdb_if.sv fakeram7_64x256_watch.sv fakeregfile_64x64_watch.sv mdc_ram_1p.sv mdc_ram_1r1w.sv mdc_ram_1r1w_sva.sv mdc_wdb.sv mdc_wdb_props.sv mdc_wdb_formal.sv
cover: read_slang -D FORMAL --top mdc_wdb_formal mdc_pkg.sv mdc_wdb_if.sv fakeram7_64x256_watch.sv fakeregfile_64x64_watch.sv mdc_ram_1p.sv mdc_ram_1r1w.sv mdc_ram_1r1w_sva.sv mdc_wdb.sv mdc_wdb_props.sv mdc_wdb_formal.sv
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
