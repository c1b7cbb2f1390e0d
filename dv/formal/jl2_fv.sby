# ============================================================================
# jl2_fv.sby : proof and cover jobs of the formal harness
# ============================================================================
[tasks]
own_ind     own     ind
own_pdr     own     pdr
dirty_ind   dirty   ind
dirty_pdr   dirty   pdr
queued_ind  queued  ind
queued_pdr  queued  pdr
retire_ind  retire  ind
retire_pdr  retire  pdr
home_bmc    home    bmc
reach       cover

[options]
ind:    mode prove
ind:    depth 20
pdr:    mode prove
bmc:    mode bmc
bmc:    depth 20
cover:  mode cover
cover:  depth 30
timeout 900
multiclock off

[engines]
ind:    smtbmc yices
pdr:    abc pdr
bmc:    smtbmc yices
cover:  smtbmc yices

[script]
own:    read_slang -D FV_OWN    --top jl2_fv_top -f rtl/jl2_sim.f -D FORMAL jl2_retire_chk.sv jl2_fv_home.sv jl2_fv_core.sv jl2_fv_top.sv
dirty:  read_slang -D FV_DIRTY  --top jl2_fv_top -f rtl/jl2_sim.f -D FORMAL jl2_retire_chk.sv jl2_fv_home.sv jl2_fv_core.sv jl2_fv_top.sv
queued: read_slang -D FV_QUEUED --top jl2_fv_top -f rtl/jl2_sim.f -D FORMAL jl2_retire_chk.sv jl2_fv_home.sv jl2_fv_core.sv jl2_fv_top.sv
retire: read_slang -D FV_RETIRE --top jl2_fv_top -f rtl/jl2_sim.f -D FORMAL jl2_retire_chk.sv jl2_fv_home.sv jl2_fv_core.sv jl2_fv_top.sv
home:   read_slang -D FV_HOME   --top jl2_fv_top -f rtl/jl2_sim.f -D FORMAL jl2_retire_chk.sv jl2_fv_home.sv jl2_fv_core.sv jl2_fv_top.sv
cover:  read_slang -D FV_COVER  --top jl2_fv_top -f rtl/jl2_sim.f -D FORMAL jl2_retire_chk.sv jl2_fv_home.sv jl2_fv_core.sv jl2_fv_top.sv
prep -top jl2_fv_top
flatten
memory_map
opt -fast

[files]
../../rtl
jl2_fv_home.sv
jl2_fv_core.sv
jl2_fv_top.sv
../checkers/jl2_retire_chk.sv
