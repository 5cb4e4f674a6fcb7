+define+LNC_ASAP7_MACROS
-F ../rtl/cluster.f
