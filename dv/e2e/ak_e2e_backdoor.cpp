/* Ackee-PDC backdoor access to memory words by hierarchical name */

#include <string.h>

#include "svdpi.h"
#include "vpi_user.h"

extern "C" {

/* Word of a memory named by its full path, or NULL */
static vpiHandle word_handle(const char *path, int index)
{
    vpiHandle memory = vpi_handle_by_name((PLI_BYTE8 *)path, NULL);
    if (memory == NULL)
        return NULL;
    return vpi_handle_by_index(memory, index);
}

int ak_e2e_peek(const char *path, int index, svBitVecVal *data)
{
    vpiHandle word = word_handle(path, index);
    s_vpi_value value;
    int size, chunk;
    if (word == NULL)
        return 0;
    size = vpi_get(vpiSize, word);
    value.format = vpiVectorVal;
    vpi_get_value(word, &value);
    for (chunk = 0; chunk < 3; chunk++)
        data[chunk] = 32 * chunk < size ? value.value.vector[chunk].aval : 0;
    return size;
}

int ak_e2e_poke(const char *path, int index, const svBitVecVal *data)
{
    vpiHandle word = word_handle(path, index);
    s_vpi_value value;
    s_vpi_vecval vector[3];
    int chunk;
    if (word == NULL)
        return 0;
    memset(vector, 0, sizeof vector);
    for (chunk = 0; chunk < 3; chunk++)
        vector[chunk].aval = data[chunk];
    value.format = vpiVectorVal;
    value.value.vector = vector;
    vpi_put_value(word, &value, NULL, vpiNoDelay);
    return 1;
}

}
