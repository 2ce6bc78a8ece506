[gold]
read_slang -D SYNTHESIS -f rtl/cmb_default.f --top cmb_fuse_prog
prep -top cmb_fuse_prog
memory_map

[gate]
!rm -rf build/eqy/M39/gate && mkdir -p build/eqy/M39/gate && cp -r rtl rtl/cmb_default.f build/eqy/M39/gate/
!python3 -c "import sys; sys.path.insert(0, 'scripts'); import mutants; row = next(r for r in mutants.read_table() if r['id'] == 'M39'); sys.exit(not mutants.apply_row(row, 'build/eqy/M39/gate'))"
read_slang -D SYNTHESIS -F build/eqy/M39/gate/cmb_default.f --top cmb_fuse_prog
prep -top cmb_fuse_prog
memory_map

# The void flag differs only in the idle state, and every start loads it, so the flag and the
# state register stay unmatched. The next-state signals and state decodes are proved as one
# partition, because a decode cut loose from the state register lets the state leave idle
# without a start.
[match cmb_fuse_prog]
gold-nomatch void_r
gold-nomatch void_nxt
gold-nomatch state_r
gold-nomatch state_nxt
gold-nomatch pass
gold-nomatch may_repulse
gold-nomatch void_left

[collect *]
group /(.*_nxt|o_req_pgm|o_req_valid|o_done|reading)/
group * \1

# k-induction in sby closes the unchanged partitions and pdr takes the ones it
# leaves undecided. The sat strategy is not used, because its base case has no
# model when gate registers must start defined, so it passes any partition.
[strategy induction]
use sby
engine smtbmc yices
depth 5

[strategy pdr]
use sby
engine abc pdr
