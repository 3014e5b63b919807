/* The C side of DPI (IEEE 1800 Annex H, I). */
#ifndef INCLUDED_SVDPI
#define INCLUDED_SVDPI
#include <inttypes.h>
#ifdef __cplusplus
extern "C" {
#endif
#define DPI_DLLISPEC
#define DPI_DLLESPEC
#ifndef DPI_EXTERN
#define DPI_EXTERN
#endif
#define sv_0 0
#define sv_1 1
#define sv_z 2
#define sv_x 3
typedef uint8_t svScalar;
typedef svScalar svBit, svLogic;
#ifndef VPI_VECVAL
#define VPI_VECVAL
typedef struct t_vpi_vecval { uint32_t aval, bval; } s_vpi_vecval, *p_vpi_vecval;
#endif
typedef s_vpi_vecval svLogicVecVal;
typedef uint32_t svBitVecVal;
#define SV_PACKED_DATA_NELEMS(WIDTH) (((WIDTH) + 31) >> 5)
#define SV_CANONICAL_SIZE(WIDTH) SV_PACKED_DATA_NELEMS(WIDTH)
#define SV_MASK(N) (~(0xffffffffU << (N)))
#define SV_GET_UNSIGNED_BITS(VALUE, N) ((N) == 32 ? (VALUE) : ((VALUE) & SV_MASK(N)))
#define SV_GET_SIGNED_BITS(VALUE, N) ((N) == 32 ? (VALUE) : (((VALUE) & (1U << (N))) ? ((VALUE) | ~SV_MASK(N)) : ((VALUE) & SV_MASK(N))))
#ifndef VPI_TIME
#define VPI_TIME
typedef struct t_vpi_time { int32_t type; uint32_t high, low; double real; } s_vpi_time, *p_vpi_time;
#define vpiScaledRealTime 1
#define vpiSimTime 2
#define vpiSuppressTime 3
#endif
typedef s_vpi_time svTimeVal;
#define sv_scaled_real_time vpiScaledRealTime
#define sv_sim_time vpiSimTime
typedef void *svScope, *svOpenArrayHandle, *svBitPackedArrRef, *svLogicPackedArrRef;
typedef unsigned int svBitVec32;
typedef struct { unsigned int c, d; } svLogicVec32;

const char* svDpiVersion(void);
svBit svGetBitselBit(const svBitVecVal* s, int i);
svLogic svGetBitselLogic(const svLogicVecVal* s, int i);
void svPutBitselBit(svBitVecVal* d, int i, svBit s);
void svPutBitselLogic(svLogicVecVal* d, int i, svLogic s);
void svGetPartselBit(svBitVecVal* d, const svBitVecVal* s, int i, int w);
void svGetPartselLogic(svLogicVecVal* d, const svLogicVecVal* s, int i, int w);
void svPutPartselBit(svBitVecVal* d, const svBitVecVal s, int i, int w);
void svPutPartselLogic(svLogicVecVal* d, const svLogicVecVal s, int i, int w);
int svLeft(const svOpenArrayHandle h, int d);
int svRight(const svOpenArrayHandle h, int d);
int svLow(const svOpenArrayHandle h, int d);
int svHigh(const svOpenArrayHandle h, int d);
int svIncrement(const svOpenArrayHandle h, int d);
int svSize(const svOpenArrayHandle h, int d);
int svDimensions(const svOpenArrayHandle h);
void* svGetArrayPtr(const svOpenArrayHandle h);
int svSizeOfArray(const svOpenArrayHandle h);
#define PV_ELEMENT(n, ...) \
    void* svGetArrElemPtr##n(const svOpenArrayHandle h, __VA_ARGS__); \
    void svPutBitArrElem##n##VecVal(const svOpenArrayHandle d, const svBitVecVal* s, __VA_ARGS__); \
    void svPutLogicArrElem##n##VecVal(const svOpenArrayHandle d, const svLogicVecVal* s, __VA_ARGS__); \
    void svGetBitArrElem##n##VecVal(svBitVecVal* d, const svOpenArrayHandle s, __VA_ARGS__); \
    void svGetLogicArrElem##n##VecVal(svLogicVecVal* d, const svOpenArrayHandle s, __VA_ARGS__); \
    void svPutBitArrElem##n##Vec32(const svOpenArrayHandle d, const svBitVec32* s, __VA_ARGS__); \
    void svPutLogicArrElem##n##Vec32(const svOpenArrayHandle d, const svLogicVec32* s, __VA_ARGS__); \
    void svGetBitArrElem##n##Vec32(svBitVec32* d, const svOpenArrayHandle s, __VA_ARGS__); \
    void svGetLogicArrElem##n##Vec32(svLogicVec32* d, const svOpenArrayHandle s, __VA_ARGS__); \
    svBit svGetBitArrElem##n(const svOpenArrayHandle s, __VA_ARGS__); \
    svLogic svGetLogicArrElem##n(const svOpenArrayHandle s, __VA_ARGS__); \
    void svPutLogicArrElem##n(const svOpenArrayHandle d, svLogic v, __VA_ARGS__); \
    void svPutBitArrElem##n(const svOpenArrayHandle d, svBit v, __VA_ARGS__);
PV_ELEMENT(, int i, ...)
PV_ELEMENT(1, int i)
PV_ELEMENT(2, int i, int j)
PV_ELEMENT(3, int i, int j, int k)
#undef PV_ELEMENT
svScope svGetScope(void);
svScope svSetScope(const svScope scope);
const char* svGetNameFromScope(const svScope scope);
svScope svGetScopeFromName(const char* name);
int svPutUserData(const svScope scope, void* key, void* data);
void* svGetUserData(const svScope scope, void* key);
int svGetCallerInfo(const char** file, int* line);
int svIsDisabledState(void);
void svAckDisabledState(void);
int svGetTime(const svScope scope, svTimeVal* time);
int svGetTimeUnit(const svScope scope, int32_t* unit);
int svGetTimePrecision(const svScope scope, int32_t* precision);

int svSizeOfBitPackedArr(int width);
int svSizeOfLogicPackedArr(int width);
void svPutBitVec32(svBitPackedArrRef d, const svBitVec32* s, int w);
void svPutLogicVec32(svLogicPackedArrRef d, const svLogicVec32* s, int w);
void svGetBitVec32(svBitVec32* d, const svBitPackedArrRef s, int w);
void svGetLogicVec32(svLogicVec32* d, const svLogicPackedArrRef s, int w);
svBit svGetSelectBit(const svBitPackedArrRef s, int i);
svLogic svGetSelectLogic(const svLogicPackedArrRef s, int i);
void svPutSelectBit(svBitPackedArrRef d, int i, svBit s);
void svPutSelectLogic(svLogicPackedArrRef d, int i, svLogic s);
void svGetPartSelectBit(svBitVec32* d, const svBitPackedArrRef s, int i, int w);
svBitVec32 svGetBits(const svBitPackedArrRef s, int i, int w);
svBitVec32 svGet32Bits(const svBitPackedArrRef s, int i);
uint64_t svGet64Bits(const svBitPackedArrRef s, int i);
void svGetPartSelectLogic(svLogicVec32* d, const svLogicPackedArrRef s, int i, int w);
void svPutPartSelectBit(svBitPackedArrRef d, const svBitVec32 s, int i, int w);
void svPutPartSelectLogic(svLogicPackedArrRef d, const svLogicVec32* s, int i, int w);
#ifdef __cplusplus
}
#endif
#endif
