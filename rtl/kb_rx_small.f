-Irtl/include
-GSYMS_PER_CLK=32
-f rtl/kb_rx.f
-f rtl/macros.f
