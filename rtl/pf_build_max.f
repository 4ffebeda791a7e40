+define+PF_SYMS=16
+define+PF_CONTEXTS=16
+define+PF_TAPS=15
+define+PF_PHASES=32
+incdir+rtl
-f rtl/pf_rtl.f
