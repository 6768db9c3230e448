[tasks]
loss
credit
flush
progress

[options]
mode prove
timeout 400
loss: depth 6
credit: depth 6
flush: depth 6
progress: depth 17

[engines]
abc pdr
smtbmc yices

[script]
loss: read_slang -D FA_PROP_LOSS -I . -f rtl/fa_router.f fa_formal_top.sv --top fa_formal_top
credit: read_slang -D FA_PROP_CREDIT -I . -f rtl/fa_router.f fa_formal_top.sv --top fa_formal_top
flush: read_slang -D FA_PROP_FLUSH -I . -f rtl/fa_router.f fa_formal_top.sv --top fa_formal_top
progress: read_slang -D FA_PROP_PROGRESS -I . -f rtl/fa_router.f fa_formal_top.sv --top fa_formal_top
prep -top fa_formal_top
memory_map
opt -fast

[files]
rtl ../rtl
fa_formal_top.sv
fa_formal_props.svh
