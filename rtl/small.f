+define+TCT_BUILD_SMALL
-F units.f
