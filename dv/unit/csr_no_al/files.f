-f dv/unit/csr/files.f
-GAdaptiveList=0
