-F rpa.f
-F rpa_chk.f
