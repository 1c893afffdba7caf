-F tb_agen.f
-F ../macros/macros.f
