-F smg_files.f
-GICACHE_EN=0
