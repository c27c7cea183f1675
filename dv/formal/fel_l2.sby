[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14
multiclock off
timeout 600

[engines]
bmc: abc bmc3
cover: btor btormc

[script]
read_slang -D SYNTHESIS -D FORMAL -f dv/formal/formal.f --top fel_l2_formal
prep -top fel_l2_formal

[files]
rtl rtl
dv/formal dv/formal
