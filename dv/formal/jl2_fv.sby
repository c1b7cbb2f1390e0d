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
reach       cover

[options]
ind:    mode prove
pdr:    mode prove
bmc:    mode bmc
cover:  mode cover
deep:   depth 40
short:  depth 6
cover:  depth 30
~cover: timeout 480
cover:  timeout 1080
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
