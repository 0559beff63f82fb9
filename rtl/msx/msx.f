rtl/msx/sfh_msx_field.v
rtl/msx/sfh_msx_walk.v
rtl/msx/sfh_msx_ext.v
rtl/msx/sfh_msx.v
