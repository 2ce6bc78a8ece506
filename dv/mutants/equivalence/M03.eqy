[gold]
read_slang -D SYNTHESIS -f rtl/cmb_default.f --top cmb_sequencer
prep -top cmb_sequencer
memory_map

[gate]
!rm -rf build/eqy/M03/gate && mkdir -p build/eqy/M03/gate && cp -r rtl rtl/cmb_default.f build/eqy/M03/gate/
!python3 -c "import sys; sys.path.insert(0, 'scripts'); import mutants; row = next(r for r in mutants.read_table() if r['id'] == 'M03'); sys.exit(not mutants.apply_row(row, 'build/eqy/M03/gate'))"
read_slang -D SYNTHESIS -F build/eqy/M03/gate/cmb_default.f --top cmb_sequencer
prep -top cmb_sequencer
memory_map

# final_r is read only in the drain state, so it is compared together with the state register
[match cmb_sequencer]
gold-nomatch final_r
gold-nomatch state_r
gold-nomatch drain_done
gold-nomatch drain_ok
gold-nomatch to_retest

# o_grp_end is the drain_done net, so it is bound into its readers and the done and
# next-group outputs are checked against the state register instead of a free input
[collect *]
bind o_grp_end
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
