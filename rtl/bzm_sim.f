-F bzm_macros.f
-F bzm_files.f
