[gold]
read_slang gold/rtl/gw_pkg.sv gold/rtl/bank/gw_data_atomic.sv --top gw_data_atomic
prep -top gw_data_atomic

[gate]
read_slang gate/rtl/gw_pkg.sv gate/rtl/bank/gw_data_atomic.sv --top gw_data_atomic
prep -top gw_data_atomic

# The mutated compare and the result it selects differ as nets, so only the
# registers are paired
[match gw_data_atomic]
gold-nomatch less_signed
gate-nomatch less_signed
gold-nomatch result
gate-nomatch result

[strategy sby]
use sby
depth 2
engine smtbmc yices
