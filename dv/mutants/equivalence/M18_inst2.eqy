[gold]
read_slang -D SYNTHESIS -f rtl/cmb_default.f --top cmb_wrapper -G INST_IDX=2
prep -top cmb_wrapper
memory_map

[gate]
!rm -rf build/eqy/M18_inst2/gate && mkdir -p build/eqy/M18_inst2/gate && cp -r rtl rtl/cmb_default.f build/eqy/M18_inst2/gate/
!python3 -c "import sys; sys.path.insert(0, 'scripts'); import mutants; row = next(r for r in mutants.read_table() if r['id'] == 'M18'); sys.exit(not mutants.apply_row(row, 'build/eqy/M18_inst2/gate'))"
read_slang -D SYNTHESIS -F build/eqy/M18_inst2/gate/cmb_default.f --top cmb_wrapper -G INST_IDX=2
prep -top cmb_wrapper
memory_map

# Reset is a free input like every other. Gold registers start unknown and the
# mutant's start at any value, and a gold bit is compared only once it is known.
# The proof therefore covers every run from the first cycle with i_rst_n low,
# with later resets at any time. A register without reset stays unknown in gold
# until it loads.

# Only registers and ports are matched. The mutant sets the clear in reset, and
# the clear reaches the fail counter and the lane signatures after reset ends,
# so its path is left unmatched. The compare, check and signature-step flags
# beside it are unmatched too, because the extra clear is harmless only while
# they still hold their reset values. The fail FIFO reads the flag through
# i_push, which stays matched, so the FIFO is proved on its own.
[match *]
gold-match g_fifo.u_fifo.i_push
gold-nomatch dec_clear_r
gold-nomatch stim_clear_r
gold-nomatch u_cmp.pipe_clear_r*
gold-nomatch u_cmp.c1_clear_r
gold-nomatch u_cmp.c2_clear_r
gold-nomatch g_trans.u_trans.pipe_clear_r*
gold-nomatch g_trans.u_trans.sig_clear_r
gold-nomatch dec_kind_r
gold-nomatch stim_cmp_r
gold-nomatch u_cmp.pipe_cmp_r*
gold-nomatch u_cmp.c1_diff_r
gold-nomatch u_cmp.c2_flag_r
gold-nomatch dec_check_r
gold-nomatch stim_check_r
gold-nomatch g_trans.u_trans.pipe_check_r*
gold-nomatch g_trans.u_trans.sig_check_r
gold-nomatch stim_trans_cmp_r
gold-nomatch g_trans.u_trans.pipe_cmp_r*
gold-nomatch g_trans.u_trans.sig_step_r
gold-nomatch /(?!(i|o)_\w+$)(?!.*_r(\[\d+\])?$).*/

# The counter, the signatures and the flag are bound into the partition of the
# word return, so their loops stay inside it and each is compared every cycle.
[collect *]
bind o_fail_flag
bind u_cmp.count_r
bind g_trans.u_trans.sig_pred_r
bind g_trans.u_trans.sig_test_r

# fewer sby runs
group rcv_*
group u_addr.*
group dec_*
group /o_(mem|cmp|fn|rec|hold|repair|test)_.*/
join *

# Every partition is decided by k-induction, with no PDR fallback. The longest
# clear path (M23 at read latency 3) closes from depth 8, so depth 10 leaves two
# cycles spare. The sat strategy is not used, because it starts every register
# undefined and also requires the mutant's registers to start defined. Its base
# case then has no model, and it passes partitions whose reset values differ.
[strategy induction]
use sby
engine smtbmc yices
depth 10
