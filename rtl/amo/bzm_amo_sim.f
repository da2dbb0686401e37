-F ../bzm_macros.f
-F bzm_amo.f
