-F smg_files.f
