rtl/bmx_array.v
rtl/bmx_array_collect.v
rtl/bmx_array_decode.v
rtl/bmx_mac_cell.v
