rtl/ing/sfh_ing_hdr.v
rtl/ing/sfh_ing_walk.v
rtl/ing/sfh_ing_store.v
rtl/ing/sfh_ing_desc.v
rtl/ing/sfh_ing.v
