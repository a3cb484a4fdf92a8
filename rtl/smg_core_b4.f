-F smg_files.f
-GBLOCKS=4
