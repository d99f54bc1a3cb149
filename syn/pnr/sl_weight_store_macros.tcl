place_macro -macro_name {u_sram.u_check} -location {3.026 3.12} -orientation MY
place_macro -macro_name {u_sram.g_bank\[0\].u_data} -location {11.206 3.12} -orientation MY
place_macro -macro_name {u_sram.g_bank\[1\].u_data} -location {53.802 3.12} -orientation R0
