# ============================================================================
# jl2_fv.sby : proof and cover jobs of the formal harness
# ============================================================================
[tasks]
own_ind     own     ind deep
own_pdr     own     pdr
dirty_ind   dirty   ind deep
dirty_pdr   dirty   pdr
queued_ind  queued  ind short
queued_pdr  queued  pdr
retire_ind  retire  ind deep
retire_pdr  retire  pdr
home_bmc    home    bmc deep
inv_bmc     inv     bmc deep
reach       cover

[options]
ind:    mode prove
pdr:    mode prove
bmc:    mode bmc
cover:  mode cover
deep:   depth 40
short:  depth 6
cover:  depth 30
~pdr:   timeout 540
pdr:    timeout 1200
multiclock off

[engines]
ind:    smtbmc yices
pdr:    abc pdr
bmc:    smtbmc yices
cover:  smtbmc yices

[script]
read_rtlil jl2_fv.il
# Inductions carry the harness invariants (i_*) beside their property.
own_ind:    chformal -remove t:$check c:*a_single_owner c:*i_* %u %d
own_pdr:    chformal -remove t:$check c:*a_single_owner %d
dirty_ind:  chformal -remove t:$check c:*a_dirty_once c:*i_* %u %d
dirty_pdr:  chformal -remove t:$check c:*a_dirty_once %d
queued: chformal -remove t:$check c:*a_queued_silent %d
retire: chformal -remove t:$check c:*a_retire_bound %d
home:   chformal -remove t:$check c:*a_home_rules %d
inv:    chformal -remove t:$check c:*i_* %d
cover:  chformal -remove t:$check c:*c_* %d
# Out-of-range part selects ($shiftx) leave x bits that only show after
# techmap, and the AIGER writer takes none, so map first and make every x
# bit a free value. A free value allows more than x does.
pdr:    opt -full
pdr:    techmap
pdr:    opt -fast
pdr:    setundef -anyseq

[files]
../../build/formal/jl2_fv.il
