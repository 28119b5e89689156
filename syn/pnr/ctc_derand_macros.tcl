# =============================================================================
# ctc_derand_macros.tcl : macro placement of the derandomizer
# =============================================================================
# The slot store is eleven register files side by side with their pins on the
# left edge. Each one gets a channel of about 20 um in front of its pins,
# because the placer's own packing left too little room for 212 pins an edge.

place_macro -macro_name {u_queue.u_desc.g_macro.g_row\[0\].g_column\[0\].u_macro} -location {14 6} -orientation R0
place_macro -macro_name {u_queue.u_desc.g_macro.g_row\[0\].g_column\[1\].u_macro} -location {42 6} -orientation R0
place_macro -macro_name {u_store.g_macro.g_row\[0\].g_column\[0\].u_macro} -location {70 6} -orientation R0
place_macro -macro_name {u_store.g_macro.g_row\[0\].g_column\[1\].u_macro} -location {98 6} -orientation R0
place_macro -macro_name {u_store.g_macro.g_row\[0\].g_column\[2\].u_macro} -location {126 6} -orientation R0
place_macro -macro_name {u_store.g_macro.g_row\[0\].g_column\[3\].u_macro} -location {14 54} -orientation R0
place_macro -macro_name {u_store.g_macro.g_row\[0\].g_column\[4\].u_macro} -location {42 54} -orientation R0
place_macro -macro_name {u_store.g_macro.g_row\[0\].g_column\[5\].u_macro} -location {70 54} -orientation R0
place_macro -macro_name {u_store.g_macro.g_row\[0\].g_column\[6\].u_macro} -location {98 54} -orientation R0
place_macro -macro_name {u_store.g_macro.g_row\[0\].g_column\[7\].u_macro} -location {126 54} -orientation R0
place_macro -macro_name {u_store.g_macro.g_row\[0\].g_column\[8\].u_macro} -location {14 102} -orientation R0
place_macro -macro_name {u_store.g_macro.g_row\[0\].g_column\[9\].u_macro} -location {42 102} -orientation R0
place_macro -macro_name {u_store.g_macro.g_row\[0\].g_column\[10\].u_macro} -location {70 102} -orientation R0
