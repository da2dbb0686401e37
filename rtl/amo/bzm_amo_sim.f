-F ../bzm_macros.f
-F bzm_amo_files.f
