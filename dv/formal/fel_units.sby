[tasks]
coh_kind coh kind
coh_cover coh cover
rsp_kind rsp kind
rsp_cover rsp cover
wait_kind wait kind
wait_cover wait cover
pipe_kind pipe deep
issue_kind issue kind
csr_kind csr kind
ingress_kind ingress kind
ingress_cover ingress cover
mshr_kind mshr kind
mshr_cover mshr long_cover
dma_wr_kind dma_wr long_kind
dma_wr_cover dma_wr cover
dma_rd_kind dma_rd long_kind
dma_rd_cover dma_rd long_cover

[options]
kind: mode prove
kind: depth 3
deep: mode prove
deep: depth 6
long_kind: mode prove
long_kind: depth 12
cover: mode cover
cover: depth 12
long_cover: mode cover
long_cover: depth 24
multiclock off
timeout 600

[engines]
kind: smtbmc yices
deep: smtbmc yices
long_kind: smtbmc yices
cover: btor btormc
long_cover: btor btormc

[script]
coh: read_slang -D SYNTHESIS -D FORMAL -f dv/formal/units.f --top fel_coh_formal
coh: prep -top fel_coh_formal
rsp: read_slang -D SYNTHESIS -D FORMAL -f dv/formal/units.f --top fel_rsp_formal
rsp: prep -top fel_rsp_formal
wait: read_slang -D SYNTHESIS -D FORMAL -f dv/formal/units.f --top fel_wait_formal
wait: prep -top fel_wait_formal
pipe: read_slang -D SYNTHESIS -D FORMAL -f dv/formal/pipe.f --top fel_pipe_formal
pipe: prep -top fel_pipe_formal
issue: read_slang -D SYNTHESIS -D FORMAL -f dv/formal/issue.f --top fel_issue_formal
issue: prep -top fel_issue_formal
csr: read_slang -D SYNTHESIS -D FORMAL -f dv/formal/csr.f --top fel_csr_formal
csr: prep -top fel_csr_formal
ingress: read_slang -D SYNTHESIS -D FORMAL -f dv/formal/units.f --top fel_ingress_formal
ingress: prep -top fel_ingress_formal
mshr: read_slang -D SYNTHESIS -D FORMAL -f dv/formal/mshr.f --top fel_mshr_formal
mshr: prep -top fel_mshr_formal
mshr: memory_map
mshr: opt_clean
dma_wr: read_slang -D SYNTHESIS -D FORMAL -f dv/formal/dma_wr.f --top fel_dma_wr_formal
dma_wr: prep -top fel_dma_wr_formal
dma_rd: read_slang -D SYNTHESIS -D FORMAL -f dv/formal/dma_rd.f --top fel_dma_rd_formal
dma_rd: prep -top fel_dma_rd_formal

[files]
rtl rtl
dv/formal dv/formal
