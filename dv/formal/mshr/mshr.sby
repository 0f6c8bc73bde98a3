# Chain invariants and the write-back slot match of the outstanding manager at
# 4 PIDs, and lock exclusion
# chain_*: without locks (every engine but QPC)
# qpc_*: with the QPC lock walk, lock chains and unlocks
# lock_*: the lock table against the way states of a 2-set, 2-way cache
# *_ind: 1-inductive (smtbmc), *_pdr: the same set by abc pdr,
# *_cover: reachability of the states the proofs rely on
# abc pdr did not converge on the lock build within 15 minutes, so qpc has no
# pdr task

[tasks]
chain_ind chain ind
chain_pdr chain pdr
chain_cover chain cover
qpc_ind qpc ind
qpc_cover qpc cover
lock_ind lock ind
lock_pdr lock pdr
lock_cover lock cover

[options]
ind: mode prove
ind: depth 1
pdr: mode prove
cover: mode cover
cover: depth 24

[engines]
ind: smtbmc yices
pdr: abc pdr
cover: smtbmc yices

[script]
plugin -i slang
chain: read_slang -DSYNTHESIS -DFORMAL --top mshr_formal -f files.f
qpc: read_slang -DSYNTHESIS -DFORMAL -DLOCKS --top mshr_formal -f files.f
lock: read_slang -DSYNTHESIS -DFORMAL --top lock_formal sb_pkg.sv sb_lock_table.sv lock_formal.sv
chain: prep -top mshr_formal
qpc: prep -top mshr_formal
lock: prep -top lock_formal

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
../../../rtl/cache/sb_mshr_offer.sv
../../../rtl/cache/sb_mshr_table.sv
../../../rtl/cache/sb_mshr_fill.sv
../../../rtl/cache/sb_mshr_wait.sv
../../../rtl/cache/sb_mshr.sv
../../../rtl/cache/sb_lock_table.sv
mshr_formal.sv
lock_formal.sv
