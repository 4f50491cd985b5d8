/* =============================================================================
 * tb_tx_top_load_measure.c : spectral figures of the captured output
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#ifdef __cplusplus
extern "C" {
#endif

#define PI             3.14159265358979323846
#define OUTPUT_RATE    51.2e6
#define FULL_SCALE     32767.0
#define SEGMENT        32768
#define MAX_ALONE      32

static int     length;
static double *sample_re;
static double *sample_im;
static double *reference_re;
static double *reference_im;
static int     references;
static double *expected_re;
static double *expected_im;
static double *alone_re[MAX_ALONE];
static double *alone_im[MAX_ALONE];
static int     alone_channels;

/* ---------------------------------------------------------------------------
 * Transform and window
 * --------------------------------------------------------------------------- */

static void fft(double *re, double *im, int n)
{
    int i, j, size;

    for (i = 1, j = 0; i < n; i++) {
        int bit = n >> 1;
        for (; j & bit; bit >>= 1) j ^= bit;
        j ^= bit;
        if (i < j) {
            double t = re[i]; re[i] = re[j]; re[j] = t;
            t = im[i]; im[i] = im[j]; im[j] = t;
        }
    }
    for (size = 2; size <= n; size <<= 1) {
        double step = -2.0 * PI / size;
        int half = size / 2;
        for (i = 0; i < n; i += size) {
            for (j = 0; j < half; j++) {
                double c = cos(step * j);
                double s = sin(step * j);
                double xr = re[i + j + half] * c - im[i + j + half] * s;
                double xi = re[i + j + half] * s + im[i + j + half] * c;
                re[i + j + half] = re[i + j] - xr;
                im[i + j + half] = im[i + j] - xi;
                re[i + j] += xr;
                im[i + j] += xi;
            }
        }
    }
}

/* Four-term Blackman-Harris, periodic */
static double window_at(int k, int n)
{
    double x = 2.0 * PI * k / n;
    return 0.35875 - 0.48829 * cos(x) + 0.14128 * cos(2 * x) - 0.01168 * cos(3 * x);
}

/* Power of the bins whose frequency lies in [low, high] Hz, taken circularly */
static double band_power(const double *power, int n, double low, double high)
{
    double spacing = OUTPUT_RATE / n;
    long   first = (long)ceil(low / spacing - 1e-9);
    long   last = (long)floor(high / spacing + 1e-9);
    double sum = 0.0;
    long   k;

    for (k = first; k <= last; k++) sum += power[((k % n) + n) % n];
    return sum;
}

/* ---------------------------------------------------------------------------
 * Capture
 * --------------------------------------------------------------------------- */

void measure_reset(int samples)
{
    int i;
    for (i = 0; i < alone_channels; i++) {
        free(alone_re[i]);
        free(alone_im[i]);
    }
    alone_channels = 0;
    free(expected_re);
    free(expected_im);
    expected_re = (double *)calloc(samples, sizeof(double));
    expected_im = (double *)calloc(samples, sizeof(double));
    free(sample_re);
    free(sample_im);
    free(reference_re);
    free(reference_im);
    length = samples;
    sample_re = (double *)calloc(samples, sizeof(double));
    sample_im = (double *)calloc(samples, sizeof(double));
    reference_re = (double *)calloc(samples, sizeof(double));
    reference_im = (double *)calloc(samples, sizeof(double));
    references = 0;
}

void measure_sample(int index, int re, int im, int wanted_re, int wanted_im)
{
    if (index < 0 || index >= length) return;
    sample_re[index] = re;
    sample_im[index] = im;
    expected_re[index] = wanted_re;
    expected_im[index] = wanted_im;
}

/*
 * Output of each channel of the phase alone, as the model gives it, one line
 * per sample holding "re im" for every channel. Returns the samples read.
 */
int measure_alone(const char *path, int channels)
{
    FILE *file = fopen(path, "r");
    int   count = 0, i, re, im, complete = 1;

    for (i = 0; i < alone_channels; i++) {
        free(alone_re[i]);
        free(alone_im[i]);
    }
    alone_channels = 0;
    if (file == NULL || channels > MAX_ALONE) {
        if (file != NULL) fclose(file);
        return -1;
    }
    alone_channels = channels;
    for (i = 0; i < channels; i++) {
        alone_re[i] = (double *)calloc(length, sizeof(double));
        alone_im[i] = (double *)calloc(length, sizeof(double));
    }
    while (count < length && complete) {
        for (i = 0; i < channels; i++) {
            if (fscanf(file, "%d %d", &re, &im) != 2) {
                complete = 0;
                break;
            }
            alone_re[i][count] = re;
            alone_im[i][count] = im;
        }
        if (complete) count++;
    }
    fclose(file);
    return count;
}

/* Double-precision reference, one "re im" line per sample; returns the count */
int measure_reference(const char *path)
{
    FILE  *file = fopen(path, "r");
    double re, im;

    references = 0;
    if (file == NULL) return -1;
    while (references < length && fscanf(file, "%lf %lf", &re, &im) == 2) {
        reference_re[references] = re;
        reference_im[references] = im;
        references++;
    }
    fclose(file);
    return references;
}

/* ---------------------------------------------------------------------------
 * Purity
 * --------------------------------------------------------------------------- */

/*
 * Power of the most powerful channel-wide window that starts at least guard
 * beyond the band edge, in dB relative to the channel's own power (negative).
 * Windows step by half a width around the whole output band. Channel own is
 * taken alone: the other channels of the phase are removed by replacing the
 * model's output of the phase with the model's output of channel own alone,
 * which leaves any difference between the capture and the model in place.
 * Returns +1000 when nothing was captured or the channel is unknown.
 */
double measure_purity(int own, double centre, double edge, double guard, double *worst_offset,
                      int *windows, double *level_dbfs)
{
    int     segments = 0;
    int     start, k;
    double *power;
    double *re;
    double *im;
    double  width = 2.0 * edge;
    double  inside, worst = 0.0, position, energy = 0.0;

    *worst_offset = 0.0;
    *windows = 0;
    *level_dbfs = -1000.0;
    if (own < 0 || own >= alone_channels || length < SEGMENT) return 1000.0;

    power = (double *)calloc(SEGMENT, sizeof(double));
    re = (double *)malloc(SEGMENT * sizeof(double));
    im = (double *)malloc(SEGMENT * sizeof(double));
    for (k = 0; k < SEGMENT; k++) energy += window_at(k, SEGMENT) * window_at(k, SEGMENT);
    for (start = 0; start + SEGMENT <= length; start += SEGMENT / 2) {
        for (k = 0; k < SEGMENT; k++) {
            double w = window_at(k, SEGMENT);
            re[k] = (sample_re[start + k] - expected_re[start + k] + alone_re[own][start + k]) * w;
            im[k] = (sample_im[start + k] - expected_im[start + k] + alone_im[own][start + k]) * w;
        }
        fft(re, im, SEGMENT);
        for (k = 0; k < SEGMENT; k++) power[k] += re[k] * re[k] + im[k] * im[k];
        segments++;
    }
    free(re);
    free(im);

    inside = band_power(power, SEGMENT, centre - edge, centre + edge);
    if (inside > 0.0)
        *level_dbfs = 10.0 * log10(inside / (segments * SEGMENT * energy) / (FULL_SCALE * FULL_SCALE));
    for (position = edge + guard + width / 2; position < OUTPUT_RATE / 2 - width / 2;
         position += width / 2) {
        int side;
        for (side = -1; side <= 1; side += 2) {
            double middle = centre + side * position;
            double sum = band_power(power, SEGMENT, middle - width / 2, middle + width / 2);
            (*windows)++;
            if (sum > worst) {
                worst = sum;
                *worst_offset = side * position;
            }
        }
    }
    free(power);
    if (inside <= 0.0) return 1000.0;
    return 10.0 * log10((worst > 0.0 ? worst : 1e-300) / inside);
}

/* ---------------------------------------------------------------------------
 * Accuracy
 * --------------------------------------------------------------------------- */

/*
 * Error of the capture against the reference in |f - centre| <= edge, in dB
 * relative to the reference there (negative), and the reference's level in
 * that band in dBFS. Returns +1000 when the reference is missing.
 */
double measure_error(double centre, double edge, double *level_dbfs)
{
    double *error_re = (double *)malloc(length * sizeof(double));
    double *error_im = (double *)malloc(length * sizeof(double));
    double *wanted_re = (double *)malloc(length * sizeof(double));
    double *wanted_im = (double *)malloc(length * sizeof(double));
    double  energy = 0.0, error = 0.0, wanted = 0.0, spacing = OUTPUT_RATE / length;
    long    k, first, last;

    *level_dbfs = -1000.0;
    if (references != length || length == 0 || (length & (length - 1)) != 0) {
        free(error_re); free(error_im); free(wanted_re); free(wanted_im);
        return 1000.0;
    }
    for (k = 0; k < length; k++) {
        double w = window_at((int)k, length);
        energy += w * w;
        error_re[k] = (sample_re[k] - reference_re[k]) * w;
        error_im[k] = (sample_im[k] - reference_im[k]) * w;
        wanted_re[k] = reference_re[k] * w;
        wanted_im[k] = reference_im[k] * w;
    }
    fft(error_re, error_im, length);
    fft(wanted_re, wanted_im, length);

    first = (long)ceil((centre - edge) / spacing - 1e-9);
    last = (long)floor((centre + edge) / spacing + 1e-9);
    for (k = first; k <= last; k++) {
        long i = ((k % length) + length) % length;
        error += error_re[i] * error_re[i] + error_im[i] * error_im[i];
        wanted += wanted_re[i] * wanted_re[i] + wanted_im[i] * wanted_im[i];
    }
    free(error_re); free(error_im); free(wanted_re); free(wanted_im);
    if (wanted <= 0.0) return 1000.0;
    *level_dbfs = 10.0 * log10(wanted / (length * energy) / (FULL_SCALE * FULL_SCALE));
    return 10.0 * log10((error > 0.0 ? error : 1e-300) / wanted);
}

#ifdef __cplusplus
}
#endif
