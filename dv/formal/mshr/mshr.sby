# Chain invariants of the outstanding manager at 4 PIDs
# p1..p5: unbounded proof of one property group each
# bmc: every group to a stated depth
# cover: reachability of the states the proofs rely on

[tasks]
p1 prove
p2 prove
p3 prove
p4 prove
p5 prove
bmc all
cover all

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
plugin -i slang
p1: read_slang -DSYNTHESIS -DFORMAL -DCHECK_P1 --top mshr_formal -f files.f
p2: read_slang -DSYNTHESIS -DFORMAL -DCHECK_P2 --top mshr_formal -f files.f
p3: read_slang -DSYNTHESIS -DFORMAL -DCHECK_P3 --top mshr_formal -f files.f
p4: read_slang -DSYNTHESIS -DFORMAL -DCHECK_P4 --top mshr_formal -f files.f
p5: read_slang -DSYNTHESIS -DFORMAL -DCHECK_P5 --top mshr_formal -f files.f
all: read_slang -DSYNTHESIS -DFORMAL -DCHECK_P1 -DCHECK_P2 -DCHECK_P3 -DCHECK_P4 -DCHECK_P5 --top mshr_formal -f files.f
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
