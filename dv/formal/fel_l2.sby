[tasks]
bmc free
cover free
line_bmc line cut
line_cover line cut
story_bmc story cut
story_cover story cut
atomic_cover story_atomic cut
flush_cover flush cut long
dma_bmc dma cut long
dma_cover dma cut long

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14
line_bmc: mode bmc
line_bmc: depth 24
line_cover: mode cover
line_cover: depth 22
story_bmc: mode bmc
story_bmc: depth 44
story_cover: mode cover
story_cover: depth 42
story_cover: skip 27
atomic_cover: mode cover
atomic_cover: depth 30
flush_cover: mode cover
flush_cover: depth 30
flush_cover: skip 28
dma_bmc: mode bmc
dma_bmc: depth 20
dma_cover: mode cover
dma_cover: depth 28
dma_cover: skip 20
multiclock off
# The flush story's trace is reached in 5 to 9 minutes on one core, and the DMA jobs took up to
# 9 minutes on a loaded machine
~long: timeout 600
flush_cover: timeout 1200
dma: timeout 1200

[engines]
bmc: abc bmc3
line_bmc: abc bmc3
cover: btor btormc
line_cover: btor btormc
story_bmc: abc bmc3
story_cover: btor btormc
atomic_cover: btor btormc
flush_cover: btor btormc
dma_bmc: abc bmc3
dma_cover: btor btormc

[script]
free: read_slang -D SYNTHESIS -D FORMAL -f dv/formal/formal.f --top fel_l2_formal
line: read_slang -D SYNTHESIS -D FORMAL -D FEL_FORMAL_ONE_LINE -f dv/formal/formal.f --top fel_l2_formal
story: read_slang -D SYNTHESIS -D FORMAL -D FEL_FORMAL_STORY -f dv/formal/formal.f --top fel_l2_formal
flush: read_slang -D SYNTHESIS -D FORMAL -D FEL_FORMAL_FLUSH -f dv/formal/formal.f --top fel_l2_formal
dma: read_slang -D SYNTHESIS -D FORMAL -D FEL_FORMAL_DMA -f dv/formal/formal.f --top fel_l2_formal
story_atomic: read_slang -D SYNTHESIS -D FORMAL -D FEL_FORMAL_STORY_ATOMIC -f dv/formal/formal.f --top fel_l2_formal
prep -top fel_l2_formal
cut: cutpoint c:u_l2.u_data.g_bank*.u_ram.g_array.mem c:u_l2.u_mshr.u_store.data_r c:u_l2.u_wbuf.u_store.data_r w:u_l2.u_rsp.slot_data_r
dma: cutpoint c:u_l2.u_dma_rd.u_rbuf.data_r c:u_l2.u_dma_rd.u_rbuf.poison_r c:u_l2.u_dma_wr.u_wbuf.g_bank*.u_rows.g_behavioural.mem
cut: opt_clean
# The AIGER export stops on the undefined bits of out-of-range part selects in the DMA units,
# so they become free values, which only widens what the proof covers
dma_bmc: techmap
dma_bmc: setundef -anyseq

[files]
rtl rtl
dv/formal dv/formal
