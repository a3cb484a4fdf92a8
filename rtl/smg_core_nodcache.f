-F smg_files.f
-GDCACHE_EN=0
