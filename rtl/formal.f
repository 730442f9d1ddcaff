+define+TCT_BUILD_FORMAL
-F units.f
