# ============================================================================
# jl2_fv.sby : proof and cover jobs of the formal harness
# ============================================================================
[tasks]
own_ind     own     ind
own_pdr     own     pdr aig
dirty_ind   dirty   ind
dirty_pdr   dirty   pdr aig
queued_ind  queued  ind
queued_pdr  queued  pdr aig
retire_ind  retire  ind
retire_pdr  retire  pdr aig
open_pdr    open    pdr aig
open_bmc    open    deep aig
all_bmc     all     deep aig
own_step    own     step three
dirty_step  dirty   step three
retire_step retire  step three
queued_step queued  step six
home_bmc    home    bmc
base_bmc    base    bmc
reach       cover

[options]
ind:    mode prove
ind:    depth 40
ind:    timeout 21600
pdr:    mode prove
pdr:    timeout 21600
step:   mode prove
three:  depth 3
six:    depth 6
step:   timeout 3000
bmc:    mode bmc
bmc:    depth 40
deep:   mode bmc
deep:   depth 100
deep:   timeout 3600
home:   timeout 540
base:   timeout 21600
cover:  mode cover
cover:  depth 40
cover:  timeout 3600
multiclock off

[engines]
ind:    smtbmc yices
step:   smtbmc --induction yices
pdr:    abc --keep-going pdr
bmc:    smtbmc yices
deep:   abc bmc3
cover:  smtbmc yices

[script]
read_rtlil jl2_fv.il
# Inductions carry the harness invariants (i_*) beside their property, and
# every invariant is proved in the same run. The step jobs run the induction
# step alone, to read its counterexample. open_pdr decides the three open
# properties each on its own in one pdr process, for hosts with few solver
# slots. open_bmc runs the same three as abc bmc3 from reset, without the
# invariants, because smtbmc slows down sharply past step 20. all_bmc is
# base_bmc on abc bmc3.
own_ind:    chformal -remove t:$check c:*a_single_owner c:*i_* %u %d
own_step:   chformal -remove t:$check c:*a_single_owner c:*i_* %u %d
own_pdr:    chformal -remove t:$check c:*a_single_owner %d
dirty_ind:  chformal -remove t:$check c:*a_dirty_once c:*i_* %u %d
dirty_step: chformal -remove t:$check c:*a_dirty_once c:*i_* %u %d
dirty_pdr:  chformal -remove t:$check c:*a_dirty_once %d
queued_ind: chformal -remove t:$check c:*a_queued_silent %d
queued_pdr: chformal -remove t:$check c:*a_queued_silent %d
retire_ind:  chformal -remove t:$check c:*a_retire_bound c:*i_* %u %d
retire_pdr:  chformal -remove t:$check c:*a_retire_bound %d
retire_step: chformal -remove t:$check c:*a_retire_bound c:*i_* %u %d
queued_step: chformal -remove t:$check c:*a_queued_silent %d
open:   chformal -remove t:$check c:*a_single_owner c:*a_dirty_once c:*a_retire_bound %u %u %d
home:   chformal -remove t:$check c:*a_home_rules %d
base:   chformal -remove t:$check c:*a_* c:*i_* %u %d
all:    chformal -remove t:$check c:*a_* c:*i_* %u %d
cover:  chformal -remove t:$check c:*c_* %d
# Out-of-range part selects ($shiftx) leave x bits that only show after
# techmap, and the AIGER writer takes none, so map first and make every x
# bit a free value. A free value allows more than x does.
aig:    opt -full
aig:    techmap
aig:    opt -fast
aig:    setundef -anyseq

[files]
../../build/formal/jl2_fv.il
