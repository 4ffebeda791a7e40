+define+PF_SYMS=8
+define+PF_CONTEXTS=6
+define+PF_TAPS=7
+define+PF_PHASES=8
+incdir+rtl
-f rtl/pf_rtl.f
