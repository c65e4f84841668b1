#include <string.h>

#include <svdpi.h>
#include <vpi_user.h>

#define MAX_CHUNKS 128

#ifdef __cplusplus
extern "C" {
#endif
int pc_sram_flip(int address, int bit_index);
int pc_flip_macro_bit(const char* model, int address, int bit_index);
int pc_flip_stored_bit(const char* array, int index, int bit_index);
#ifdef __cplusplus
}
#endif

// Calls the flip of the SRAM model at the given scope. Returns its result, or -1 when there is
// no such scope.
int pc_flip_macro_bit(const char* model, int address, int bit_index) {
  svScope scope = svGetScopeFromName(model);
  if (!scope) return -1;
  svScope caller = svSetScope(scope);
  int result = pc_sram_flip(address, bit_index);
  svSetScope(caller);
  return result;
}

// Flips one bit of one word of an unpacked array, named in full. Returns 0, or -1 when the
// array, word or bit is not found.
int pc_flip_stored_bit(const char* array, int index, int bit_index) {
  vpiHandle variable = vpi_handle_by_name((PLI_BYTE8*)array, NULL);
  if (!variable) return -1;
  vpiHandle word = vpi_handle_by_index(variable, index);
  if (!word) return -1;
  int width = vpi_get(vpiSize, word);
  if (bit_index < 0 || bit_index >= width || width > 32 * MAX_CHUNKS) return -1;

  s_vpi_value value;
  s_vpi_vecval bits[MAX_CHUNKS];
  value.format = vpiVectorVal;
  vpi_get_value(word, &value);
  memcpy(bits, value.value.vector, ((width + 31) / 32) * sizeof(s_vpi_vecval));
  bits[bit_index / 32].aval ^= 1u << (bit_index % 32);
  value.value.vector = bits;
  vpi_put_value(word, &value, NULL, vpiNoDelay);
  return 0;
}
