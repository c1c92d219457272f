// =============================================================================
// model_selftest.h : reference model self-test entry
// =============================================================================

#ifndef GV_MODEL_SELFTEST_H
#define GV_MODEL_SELFTEST_H

namespace gv {

bool modelSelfTest();
bool vertexSelfTest();

}  // namespace gv

#endif
