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

# The clear and compare flags travel side by side from the decode stage to the fail counter,
# so that whole path is kept inside one partition. The fail FIFO reads the flag as i_push,
# and that alias is left unmatched to avoid a cut between the flag and the counter.
# The clear also seeds the transparent run signatures, whose check joins the fail
# flag, so the signature path and the word return stay in the same partition.
[match *]
gold-nomatch dec_clear_r
gold-nomatch dec_kind_r
gold-nomatch stim_clear_r
gold-nomatch stim_cmp_r
gold-nomatch u_cmp.i_clear
gold-nomatch u_cmp.i_cmp
gold-nomatch u_cmp.pipe_clear_r*
gold-nomatch u_cmp.pipe_cmp_r*
gold-nomatch u_cmp.c1_clear_r
gold-nomatch u_cmp.c2_clear_r
gold-nomatch u_cmp.diff_nxt
gold-nomatch u_cmp.c1_diff_r
gold-nomatch u_cmp.c2_flag_r
gold-nomatch u_cmp.o_fail_flag
gold-nomatch u_cmp.count_*
gold-nomatch u_cmp.o_fail_count
gold-nomatch fail_count
gold-nomatch cnt_r
gold-nomatch g_fifo.u_fifo.*i_push
gold-nomatch dec_check_r
gold-nomatch stim_check_r
gold-nomatch stim_trans_*
gold-nomatch check_fail
gold-nomatch u_cmp.i_check_fail
gold-nomatch g_trans.u_trans.i_clear
gold-nomatch g_trans.u_trans.i_check
gold-nomatch g_trans.u_trans.i_read
gold-nomatch g_trans.u_trans.i_cmp
gold-nomatch g_trans.u_trans.i_write
gold-nomatch g_trans.u_trans.pipe_*
gold-nomatch g_trans.u_trans.sig_*
gold-nomatch g_trans.u_trans.o_*
gold-nomatch sig_pred
gold-nomatch sig_test
gold-nomatch word_nxt

[collect *]
group o_fail_* o_cnt
group * \1

# Induction closes the unchanged partitions in one yosys run each, and pdr
# takes the ones it leaves undecided. The run time of one PDR run on the
# partition of the word return varies from about a minute to more than half an
# hour, so a run that has not decided in 400 s gives way to one with another
# SAT seed. A partition that none decides fails the proof.
[strategy induction]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
timeout 400

[strategy pdr_seed1]
use sby
engine abc pdr -S 1
timeout 400

[strategy pdr_seed2]
use sby
engine abc pdr -S 2
timeout 400
