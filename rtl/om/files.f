+incdir+rtl/include
rtl/om/flo_om_tag.v
rtl/om/flo_om.v
