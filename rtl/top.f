+incdir+rtl
-f rtl/common.f
-f rtl/path.f
-f rtl/csr.f
-f rtl/link.f
-f rtl/core.f
rtl/top/tro_replay_bus.v
rtl/top/tro_path.v
rtl/top/tro_top.v
