-f dv/formal/sizes.f
-f rtl/macros_sim.f
-f rtl/fel_l2.f
dv/formal/fel_formal_pkg.sv
dv/formal/fel_l2_formal.sv
