[tasks]
coh_kind coh kind
coh_cover coh cover
rsp_kind rsp kind
rsp_cover rsp cover
wait_kind wait kind
wait_cover wait cover

[options]
kind: mode prove
kind: depth 3
cover: mode cover
cover: depth 12
multiclock off
timeout 600

[engines]
kind: smtbmc yices
cover: btor btormc

[script]
coh: read_slang -D SYNTHESIS -D FORMAL -f dv/formal/units.f --top fel_coh_formal
coh: prep -top fel_coh_formal
rsp: read_slang -D SYNTHESIS -D FORMAL -f dv/formal/units.f --top fel_rsp_formal
rsp: prep -top fel_rsp_formal
wait: read_slang -D SYNTHESIS -D FORMAL -f dv/formal/units.f --top fel_wait_formal
wait: prep -top fel_wait_formal

[files]
rtl rtl
dv/formal dv/formal
