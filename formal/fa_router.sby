[tasks]
loss router
credit router
flush router
progress-in
cover router
progress-out

[options]
loss: mode prove
credit: mode prove
flush: mode prove
# progress-in: k-induction with smtbmc yices to depth 2. The harness
# invariants are assertions and are 1-inductive.
progress-in: mode prove
progress-in: depth 2
progress-in: timeout 120
cover: mode cover
cover: depth 16
router: timeout 480
# progress-out: k-induction with smtbmc yices to depth 4, with the harness
# invariants as assertions.
progress-out: mode prove
progress-out: depth 4
progress-out: timeout 120
loss: depth 3
credit: depth 6
flush: depth 6

[engines]
router: smtbmc yices
progress-in: smtbmc yices
progress-out: smtbmc yices

[script]
loss: read_slang -D FA_PROP_LOSS -I . -f rtl/fa_router.f fa_formal_top.sv --top fa_formal_top
credit: read_slang -D FA_PROP_CREDIT -I . -f rtl/fa_router.f fa_formal_top.sv --top fa_formal_top
flush: read_slang -D FA_PROP_FLUSH -I . -f rtl/fa_router.f fa_formal_top.sv --top fa_formal_top
cover: read_slang -D FA_COVER -I . -f rtl/fa_router.f fa_formal_top.sv --top fa_formal_top
progress-in: read_slang -f rtl/fa_router.f fa_formal_alloc_in.sv --top fa_formal_alloc_in
progress-in: prep -top fa_formal_alloc_in
progress-out: read_slang rtl/fa_pkg.sv rtl/fa_nom_if.sv rtl/fa_grant_if.sv rtl/fa_out_if.sv rtl/fa_tok_if.sv rtl/fa_ej_if.sv rtl/fa_mq_if.sv rtl/fa_lru_arb.sv rtl/fa_alloc_grant.sv rtl/fa_alloc_out.sv rtl/fa_alloc_local.sv fa_formal_grant_obs.sv fa_formal_grant.sv --top fa_formal_grant
progress-out: prep -top fa_formal_grant
router: prep -top fa_formal_top
router: memory_map
router: opt -fast
router: cutpoint w:u_router.cfg w:u_router.minj.valid w:u_router.minj.flit w:u_router.mq.room
router: cutpoint w:u_router.flush_csr.wr_valid w:u_router.flush_csr.wr_parity
router: cutpoint w:u_router.table_port*.req_* w:pready
router: opt_clean

[files]
rtl ../rtl
fa_formal_top.sv
fa_formal_props.svh
fa_formal_alloc_in.sv
fa_formal_grant.sv
fa_formal_grant_obs.sv
