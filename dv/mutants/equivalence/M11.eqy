[gold]
read_slang -D SYNTHESIS -f rtl/cmb_default.f dv/mutants/equivalence/cmb_bridge_core_qualified.sv --top cmb_bridge_core_qualified
prep -top cmb_bridge_core_qualified

[gate]
!rm -rf build/eqy/M11/gate && mkdir -p build/eqy/M11/gate && cp -r rtl rtl/cmb_default.f build/eqy/M11/gate/
!python3 -c "import sys; sys.path.insert(0, 'scripts'); import mutants; row = next(r for r in mutants.read_table() if r['id'] == 'M11'); sys.exit(not mutants.apply_row(row, 'build/eqy/M11/gate'))"
read_slang -D SYNTHESIS -F build/eqy/M11/gate/cmb_default.f dv/mutants/equivalence/cmb_bridge_core_qualified.sv --top cmb_bridge_core_qualified
prep -top cmb_bridge_core_qualified

# The register file reads o_req_write only with a grant, which needs o_req, so the wrapper
# qualifies it and the request outputs are proved as one partition
[match *]
gold-nomatch u_core.*
gold-nomatch req_write

[collect *]
group o_req*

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
