dsc_demap_sym.v
dsc_demap.v
