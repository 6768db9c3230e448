# Error counters with a wider slice of the sum, cut back to the counter width
[gold]
read_slang -Wno-error=range-oob gold/rtl/fa_pkg.sv gold/rtl/fa_mgmt_errors.sv gold/dv/mutants/eqy/fa_mgmt_errors_wrap.sv --top fa_mgmt_errors_wrap
prep -top fa_mgmt_errors_wrap

[gate]
read_slang -Wno-error=range-oob mutant/rtl/fa_pkg.sv mutant/rtl/fa_mgmt_errors.sv mutant/dv/mutants/eqy/fa_mgmt_errors_wrap.sv --top fa_mgmt_errors_wrap
prep -top fa_mgmt_errors_wrap

# One partition per module, so the proof does not run once per register bit
[collect *]
group *

[strategy sat]
use sat
depth 5
