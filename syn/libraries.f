$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
$FLOW_HOME/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
$FLOW_HOME/platforms/asap7/lib/NLDM/fakeram7_256x256.lib
$FLOW_HOME/platforms/asap7/lib/NLDM/fakeram7_64x256.lib
$FLOW_HOME/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
$FLOW_HOME/platforms/asap7/lib/NLDM/fakeregfile_64x64.lib
$FLOW_HOME/platforms/asap7/lib/NLDM/fakeregfile_32x46.lib
