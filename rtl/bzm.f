-F bzm_files.f
