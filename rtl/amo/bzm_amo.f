-F bzm_amo_files.f
