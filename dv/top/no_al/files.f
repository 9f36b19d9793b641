-f dv/top/files.f
