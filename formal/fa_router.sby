[tasks]
loss
credit
flush
progress
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 16
~progress: timeout 480
progress: timeout 120
loss: depth 3
credit: depth 6
flush: depth 6
progress: depth 17

[engines]
smtbmc yices

[script]
loss: read_slang -D FA_PROP_LOSS -I . -f rtl/fa_router.f fa_formal_top.sv --top fa_formal_top
credit: read_slang -D FA_PROP_CREDIT -I . -f rtl/fa_router.f fa_formal_top.sv --top fa_formal_top
flush: read_slang -D FA_PROP_FLUSH -I . -f rtl/fa_router.f fa_formal_top.sv --top fa_formal_top
cover: read_slang -D FA_COVER -I . -f rtl/fa_router.f fa_formal_top.sv --top fa_formal_top
progress: read_slang -f rtl/fa_router.f fa_formal_alloc.sv --top fa_formal_alloc
progress: prep -top fa_formal_alloc
~progress: prep -top fa_formal_top
~progress: memory_map
~progress: opt -fast
~progress: cutpoint w:u_router.cfg w:u_router.minj.valid w:u_router.minj.flit w:u_router.mq.room
~progress: cutpoint w:u_router.flush_csr.wr_valid w:u_router.flush_csr.wr_parity
~progress: cutpoint w:u_router.table_port*.req_* w:pready
~progress: opt_clean

[files]
rtl ../rtl
fa_formal_top.sv
fa_formal_props.svh
fa_formal_alloc.sv
