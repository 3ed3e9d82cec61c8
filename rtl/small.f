+incdir+rtl/cfg/small
+incdir+rtl/include
-f rtl/common.f
