# MACRO COLUMN
# The predictor RAMs stand in one column at the left edge, turned so that
# their pins face the core. The macro placer put the two register files side
# by side with their pins facing each other across a 4 um channel, which the
# router could not close.
set macro_x 2.187
set macro_rows {
  {gen_pred.u_bypass_pred/g_sdt_bank\[0\].u_ram/g_macro.u_macro 2.328}
  {gen_pred.u_bypass_pred/g_sdt_bank\[1\].u_ram/g_macro.u_macro 36.200}
  {gen_pred.u_bypass_pred/u_short_table/g_macro.u_macro 70.072}
  {gen_pred.u_bypass_pred/u_base_table/g_macro.u_macro 81.544}
  {gen_pred.u_bypass_pred/u_long_table/g_macro.u_macro 93.016}
}
foreach row $macro_rows {
  place_macro -macro_name [lindex $row 0] -location [list $macro_x [lindex $row 1]] -orientation R180
}
