+incdir+rtl/cfg/large8
+incdir+rtl/include
-f rtl/common.f
