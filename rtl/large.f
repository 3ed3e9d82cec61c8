+incdir+rtl/cfg/large
+incdir+rtl/include
-f rtl/common.f
