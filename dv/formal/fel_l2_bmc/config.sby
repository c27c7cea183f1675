[options]
mode bmc
depth 24
multiclock off

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -f dv/formal/formal.f --top fel_l2_formal
prep -top fel_l2_formal

[files]
rtl ../../rtl
dv/formal ../formal
