rtl/sym/sfh_sym_hash.v
rtl/sym/sfh_sym_stash.v
rtl/sym/sfh_sym.v
