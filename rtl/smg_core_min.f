-F smg_files.f
-GFPU_EN=0
-GICACHE_EN=0
-GDCACHE_EN=0
