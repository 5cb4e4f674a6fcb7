-F ../../../rtl/ring.f
+incdir+.
lnc_ring_formal.sv
lnc_ring_formal_tb.sv
