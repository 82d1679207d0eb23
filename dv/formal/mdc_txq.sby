[tasks]
prove_q2
cover_q2
bmc_q4
cover_q4

[options]
prove_q2: mode prove
bmc_q4: mode bmc
bmc_q4: depth 15
cover_q2: mode cover
cover_q2: depth 16
cover_q4: mode cover
cover_q4: depth 16

[engines]
prove_q2: abc pdr
bmc_q4: abc bmc3
cover_q2: smtbmc yices
cover_q4: smtbmc yices

[script]
prove_q2: ! sed -e 's/QDEPTH = 64;/QDEPTH = 2;/' -e 's/QIDX_W = 6;/QIDX_W = 1;/' -e 's/MERGE_DEPTH = 8;/MERGE_DEPTH = 2;/' -e 's/MERGE_IDX_W = 3;/MERGE_IDX_W = 1;/' mdc_pkg.sv > mdc_pkg_small.sv
cover_q2: ! sed -e 's/QDEPTH = 64;/QDEPTH = 2;/' -e 's/QIDX_W = 6;/QIDX_W = 1;/' -e 's/MERGE_DEPTH = 8;/MERGE_DEPTH = 2;/' -e 's/MERGE_IDX_W = 3;/MERGE_IDX_W = 1;/' mdc_pkg.sv > mdc_pkg_small.sv
bmc_q4: ! sed -e 's/QDEPTH = 64;/QDEPTH = 4;/' -e 's/QIDX_W = 6;/QIDX_W = 2;/' -e 's/MERGE_DEPTH = 8;/MERGE_DEPTH = 2;/' -e 's/MERGE_IDX_W = 3;/MERGE_IDX_W = 1;/' mdc_pkg.sv > mdc_pkg_small.sv
cover_q4: ! sed -e 's/QDEPTH = 64;/QDEPTH = 4;/' -e 's/QIDX_W = 6;/QIDX_W = 2;/' -e 's/MERGE_DEPTH = 8;/MERGE_DEPTH = 2;/' -e 's/MERGE_IDX_W = 3;/MERGE_IDX_W = 1;/' mdc_pkg.sv > mdc_pkg_small.sv
prove_q2: read_slang -D FORMAL -G EXPECT_QDEPTH=2 --top mdc_txq_formal mdc_pkg_small.sv mdc_wdb_if.sv mdc_issue_if.sv mdc_dpath_if.sv mdc_qadmit_if.sv mdc_qsched_if.sv mdc_txq_age.sv mdc_txq_link.sv mdc_txq_bank.sv mdc_txq.sv mdc_txq_props.sv mdc_txq_formal.sv
cover_q2: read_slang -D FORMAL -G EXPECT_QDEPTH=2 --top mdc_txq_formal mdc_pkg_small.sv mdc_wdb_if.sv mdc_issue_if.sv mdc_dpath_if.sv mdc_qadmit_if.sv mdc_qsched_if.sv mdc_txq_age.sv mdc_txq_link.sv mdc_txq_bank.sv mdc_txq.sv mdc_txq_props.sv mdc_txq_formal.sv
bmc_q4: read_slang -D FORMAL -G EXPECT_QDEPTH=4 -G NARROW_KEYS=1 --top mdc_txq_formal mdc_pkg_small.sv mdc_wdb_if.sv mdc_issue_if.sv mdc_dpath_if.sv mdc_qadmit_if.sv mdc_qsched_if.sv mdc_txq_age.sv mdc_txq_link.sv mdc_txq_bank.sv mdc_txq.sv mdc_txq_props.sv mdc_txq_formal.sv
cover_q4: read_slang -D FORMAL -G EXPECT_QDEPTH=4 -G NARROW_KEYS=1 --top mdc_txq_formal mdc_pkg_small.sv mdc_wdb_if.sv mdc_issue_if.sv mdc_dpath_if.sv mdc_qadmit_if.sv mdc_qsched_if.sv mdc_txq_age.sv mdc_txq_link.sv mdc_txq_bank.sv mdc_txq.sv mdc_txq_props.sv mdc_txq_formal.sv
prep -top mdc_txq_formal

[files]
rtl/mdc_pkg.sv
rtl/if/mdc_wdb_if.sv
rtl/if/mdc_issue_if.sv
rtl/if/mdc_dpath_if.sv
rtl/if/mdc_qadmit_if.sv
rtl/if/mdc_qsched_if.sv
rtl/subch/mdc_txq_age.sv
rtl/subch/mdc_txq_link.sv
rtl/subch/mdc_txq_bank.sv
rtl/subch/mdc_txq.sv
dv/formal/mdc_txq_props.sv
dv/formal/mdc_txq_formal.sv
