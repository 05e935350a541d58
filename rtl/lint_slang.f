// a unique case keeps its default so that every tool sees a full assignment;
// the unique check still fires in simulation
-Wno-case-redundant-default
// ports typed by a type parameter are cast to the package field types, which is a
// no-op only for the default structs
-Wno-useless-cast
