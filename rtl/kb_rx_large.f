-Irtl/include
-GSYMS_PER_CLK=128
-f rtl/kb_rx.f
-f rtl/macros.f
