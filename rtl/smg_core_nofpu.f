-F smg_files.f
-GFPU_EN=0
