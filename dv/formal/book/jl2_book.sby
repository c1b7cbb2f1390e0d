# ============================================================================
# jl2_book.sby : MSHR flags of the book, jl2_top with free inputs
# ============================================================================
[tasks]
book_ind    ind
book_pdr    pdr

[options]
ind:    mode prove
ind:    depth 12
pdr:    mode prove
ind:    timeout 1200
pdr:    timeout 1200
multiclock off

[engines]
ind:    smtbmc yices
pdr:    abc pdr

[script]
read_rtlil jl2_book.il
# Same x-bit handling as the pdr jobs of the harness
pdr:    opt -full
pdr:    techmap
pdr:    opt -fast
pdr:    setundef -anyseq

[files]
../../../build/formal/book/jl2_book.il
