+define+PF_SYMS=32
+define+PF_CONTEXTS=8
+define+PF_TAPS=11
+define+PF_PHASES=16
+incdir+rtl
-f rtl/pf_rtl.f
