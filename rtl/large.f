-F units.f
