# Chain invariants of the outstanding manager at 4 PIDs
# chain_ind: every property and strengthening invariant, 1-inductive
# chain_pdr: the same set by a second engine
# cover: reachability of the states the proofs rely on

[tasks]
chain_ind
chain_pdr
cover

[options]
chain_ind: mode prove
chain_ind: depth 1
chain_pdr: mode prove
cover: mode cover
cover: depth 24

[engines]
chain_ind: smtbmc yices
chain_pdr: abc pdr
cover: smtbmc yices

[script]
plugin -i slang
read_slang -DSYNTHESIS -DFORMAL --top mshr_formal -f files.f
prep -top mshr_formal

[files]
files.f
../../../rtl/common/sb_pkg.sv
../../../rtl/common/sb_first_one.sv
../../../rtl/common/sb_rr_pick.sv
../../../rtl/common/sb_fifo.sv
../../../rtl/common/sb_ram_1r1w.sv
../../../rtl/cache/sb_pid_pool.sv
../../../rtl/cache/sb_line_ram.sv
../../../rtl/cache/sb_release.sv
../../../rtl/cache/sb_mshr.sv
mshr_formal.sv
