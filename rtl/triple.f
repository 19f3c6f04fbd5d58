+define+RDD_TRIPLE
+incdir+rtl/include
+incdir+rtl/include/full
-f rtl/rdd.f
