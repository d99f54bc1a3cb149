place_macro -macro_name {u_ram.g_bank\[0\].u_macro} -location {3.026 7.968} -orientation MY
place_macro -macro_name {u_ram.g_bank\[1\].u_macro} -location {54.026 7.968} -orientation R0
