rtl/coal/pal_coal.v
