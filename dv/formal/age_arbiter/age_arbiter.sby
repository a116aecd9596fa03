[tasks]
n4_prove n4 prove
n10_prove n10 prove
n4_cover n4 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n4: read_slang -DSYNTHESIS -G N=4 --top age_arbiter_formal gw_pkg.sv gw_age_arbiter.sv age_arbiter_formal.sv
n10: read_slang -DSYNTHESIS -G N=10 --top age_arbiter_formal gw_pkg.sv gw_age_arbiter.sv age_arbiter_formal.sv
prep -top age_arbiter_formal

[files]
../../../rtl/gw_pkg.sv
../../../rtl/common/gw_age_arbiter.sv
age_arbiter_formal.sv
