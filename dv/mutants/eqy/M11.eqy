# Route table with a wider slice of the macro word, cut back to the used bits
[gold]
read_verilog -lib gold/syn/fakeram7_2048x39.v
read_slang gold/rtl/fa_pkg.sv gold/rtl/fa_table_if.sv gold/rtl/fa_sram_sp.sv gold/rtl/fa_route_table.sv gold/dv/mutants/eqy/fa_route_table_wrap.sv --top fa_route_table_wrap
prep -top fa_route_table_wrap

[gate]
read_verilog -lib mutant/syn/fakeram7_2048x39.v
read_slang mutant/rtl/fa_pkg.sv mutant/rtl/fa_table_if.sv mutant/rtl/fa_sram_sp.sv mutant/rtl/fa_route_table.sv mutant/dv/mutants/eqy/fa_route_table_wrap.sv --top fa_route_table_wrap
prep -top fa_route_table_wrap

# One partition per module, so the proof does not run once per register bit
[collect *]
group *

[strategy sat]
use sat
depth 5
