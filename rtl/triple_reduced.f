+define+RDD_TRIPLE
+incdir+rtl/include
+incdir+rtl/include/reduced
-f rtl/rdd.f
