rtl/mapper/cpd_mapper_group.sv
rtl/mapper/cpd_mapper_c3_poh.sv
rtl/mapper/cpd_mapper_c3.sv
rtl/lorx/cpd_lo_tu3_place.sv
rtl/lorx/cpd_lo_tu3.sv
rtl/lorx/cpd_lo_vc3_mon.sv
rtl/desync/cpd_desync_c3.sv
rtl/desync/cpd_desync_gloop.sv
rtl/desync/cpd_desync_group.sv
